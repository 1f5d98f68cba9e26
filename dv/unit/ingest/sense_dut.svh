  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "%m: watchdog at cycle %0d", cycle);
  end

  // The soft buffer resets its slices through registers of its own, which hold their start
  // values until the first clock edge, so assertions wait until the reset has passed them.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // streams
  logic [PORTS-1:0] s_tvalid = '0;
  logic [PORTS-1:0] s_tready;
  logic [STREAM_W-1:0] s_tdata[PORTS];
  logic [PORTS-1:0] s_tlast = '0;
  xfer_id_t s_tuser[PORTS];
  logic [PORTS*STREAM_W-1:0] s_tdata_flat;
  logic [PORTS*XFER_ID_W-1:0] s_tuser_flat;

  for (genvar p = 0; p < PORTS; p++) begin : g_flat
    assign s_tdata_flat[p*STREAM_W+:STREAM_W]   = s_tdata[p];
    assign s_tuser_flat[p*XFER_ID_W+:XFER_ID_W] = s_tuser[p];
  end

  // sequencer side
  logic slot_req_valid = 1'b0;
  logic slot_req_ready;
  slot_request_t slot_req = '0;
  logic slot_grant_valid;
  slot_grant_t slot_grant;
  logic slot_close_valid = 1'b0;
  slot_t slot_close_slot = '0;
  logic slot_close_replica = 1'b0;
  logic slot_free_valid = 1'b0;
  slot_t slot_free_slot = '0;
  logic report_valid;
  logic report_ready = 1'b1;
  ingest_report_t report;

  // mapper and calibration side
  logic load_rd_valid = 1'b0;
  logic load_rd_ready;
  slot_t load_rd_slot = '0;
  column_t load_rd_column = '0;
  logic load_rd_data_valid;
  logic load_end_valid = 1'b0;
  slot_t load_end_slot = '0;
  logic cal_rd_valid = 1'b0;
  logic cal_rd_ready;
  slot_t cal_rd_slot = '0;
  column_t cal_rd_column = '0;
  logic cal_rd_data_valid;
  logic [LANES-1:0] rd_data[REPLICAS][PLANES];

  // code table
  csr_req_t csr_req = '0;
  csr_rsp_t csr_rsp_code;
  csr_rsp_t csr_rsp_sense;
  csr_rsp_t csr_rsp;
  logic current_valid[NUM_CODES];
  version_t current_version[NUM_CODES];
  code_params_t params[VERSIONS];
  logic cv_en[PORTS];
  code_id_t cv_code[PORTS];
  version_t cv_version[PORTS];
  logic [CIRC_W-1:0] cv_index[PORTS];
  logic cv_valid[PORTS];
  column_entry_t cv_entry[PORTS];
  logic sch_valid;
  sched_entry_t sch_entry;
  logic commit_irq;

  assign csr_rsp = csr_rsp_code | csr_rsp_sense;

  ks_code_table #(
      .NUM_PORTS(PORTS)
  ) code_table (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_req        (csr_req),
      .o_csr_rsp        (csr_rsp_code),
      .o_current_valid  (current_valid),
      .o_current_version(current_version),
      .i_bind_valid     (1'b0),
      .i_bind_code      ('0),
      .i_bind_version   ('0),
      .i_release_valid  (1'b0),
      .i_release_code   ('0),
      .i_release_version('0),
      .o_params         (params),
      .i_cv_en          (cv_en),
      .i_cv_code        (cv_code),
      .i_cv_version     (cv_version),
      .i_cv_index       (cv_index),
      .o_cv_valid       (cv_valid),
      .o_cv_entry       (cv_entry),
      .i_sch_en         (1'b0),
      .i_sch_code       ('0),
      .i_sch_version    ('0),
      .i_sch_index      ('0),
      .o_sch_valid      (sch_valid),
      .o_sch_entry      (sch_entry),
      .o_commit_irq     (commit_irq)
  );

  ks_sense_path #(
      .NUM_PORTS(PORTS),
      .NUM_SLOTS(SLOTS),
      .NUM_TAGS (TAGS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_s_tvalid          (s_tvalid),
      .o_s_tready          (s_tready),
      .i_s_tdata           (s_tdata_flat),
      .i_s_tlast           (s_tlast),
      .i_s_tuser           (s_tuser_flat),
      .i_slot_req_valid    (slot_req_valid),
      .o_slot_req_ready    (slot_req_ready),
      .i_slot_req          (slot_req),
      .o_slot_grant_valid  (slot_grant_valid),
      .o_slot_grant        (slot_grant),
      .i_slot_close_valid  (slot_close_valid),
      .i_slot_close_slot   (slot_close_slot),
      .i_slot_close_replica(slot_close_replica),
      .i_slot_free_valid   (slot_free_valid),
      .i_slot_free_slot    (slot_free_slot),
      .o_report_valid      (report_valid),
      .i_report_ready      (report_ready),
      .o_report            (report),
      .i_load_rd_valid     (load_rd_valid),
      .o_load_rd_ready     (load_rd_ready),
      .i_load_rd_slot      (load_rd_slot),
      .i_load_rd_column    (load_rd_column),
      .o_load_rd_data_valid(load_rd_data_valid),
      .i_load_end_valid    (load_end_valid),
      .i_load_end_slot     (load_end_slot),
      .i_cal_rd_valid      (cal_rd_valid),
      .o_cal_rd_ready      (cal_rd_ready),
      .i_cal_rd_slot       (cal_rd_slot),
      .i_cal_rd_column     (cal_rd_column),
      .o_cal_rd_data_valid (cal_rd_data_valid),
      .o_rd_data           (rd_data),
      .o_cv_en             (cv_en),
      .o_cv_code           (cv_code),
      .o_cv_version        (cv_version),
      .o_cv_index          (cv_index),
      .i_cv_valid          (cv_valid),
      .i_cv_entry          (cv_entry),
      .i_params            (params),
      .i_csr_req           (csr_req),
      .o_csr_rsp           (csr_rsp_sense)
  );
