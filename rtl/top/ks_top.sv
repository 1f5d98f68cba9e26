module ks_top
  import ks_pkg::*;
#(
  parameter int NUM_CORES = 4,
  parameter int NUM_TAGS = 128,
  parameter int NUM_PORTS = 4,
  parameter int NUM_SLOTS = 16,
  parameter int FLASH_CREDITS = 32
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  // register slave
  input  logic                           i_csr_awvalid,
  output logic                           o_csr_awready,
  input  logic [CSR_ADDR_W-1:0]          i_csr_awaddr,
  input  logic                           i_csr_wvalid,
  output logic                           o_csr_wready,
  input  logic [CSR_DATA_W-1:0]          i_csr_wdata,
  input  logic [CSR_DATA_W/8-1:0]        i_csr_wstrb,
  output logic                           o_csr_bvalid,
  input  logic                           i_csr_bready,
  output logic [1:0]                     o_csr_bresp,
  input  logic                           i_csr_arvalid,
  output logic                           o_csr_arready,
  input  logic [CSR_ADDR_W-1:0]          i_csr_araddr,
  output logic                           o_csr_rvalid,
  input  logic                           i_csr_rready,
  output logic [CSR_DATA_W-1:0]          o_csr_rdata,
  output logic [1:0]                     o_csr_rresp,

  // host master
  output logic                           o_m_awvalid,
  input  logic                           i_m_awready,
  output logic [HOST_ID_W-1:0]           o_m_awid,
  output logic [ADDR_W-1:0]              o_m_awaddr,
  output logic [7:0]                     o_m_awlen,
  output logic [2:0]                     o_m_awsize,
  output logic [1:0]                     o_m_awburst,
  output logic                           o_m_wvalid,
  input  logic                           i_m_wready,
  output logic [HOST_DATA_W-1:0]         o_m_wdata,
  output logic [HOST_DATA_W/8-1:0]       o_m_wstrb,
  output logic                           o_m_wlast,
  input  logic                           i_m_bvalid,
  output logic                           o_m_bready,
  input  logic [HOST_ID_W-1:0]           i_m_bid,
  input  logic [1:0]                     i_m_bresp,
  output logic                           o_m_arvalid,
  input  logic                           i_m_arready,
  output logic [HOST_ID_W-1:0]           o_m_arid,
  output logic [ADDR_W-1:0]              o_m_araddr,
  output logic [7:0]                     o_m_arlen,
  output logic [2:0]                     o_m_arsize,
  output logic [1:0]                     o_m_arburst,
  input  logic                           i_m_rvalid,
  output logic                           o_m_rready,
  input  logic [HOST_ID_W-1:0]           i_m_rid,
  input  logic [HOST_DATA_W-1:0]         i_m_rdata,
  input  logic [1:0]                     i_m_rresp,
  input  logic                           i_m_rlast,

  output logic                           o_irq,

  // flash requests and responses
  output logic                           o_freq_valid,
  input  logic                           i_freq_ready,
  output logic                           o_freq_kind,
  output logic [REQ_ID_W-1:0]            o_freq_id,
  output logic [7:0]                     o_freq_channel,
  output logic [7:0]                     o_freq_die,
  output logic [15:0]                    o_freq_block,
  output logic [15:0]                    o_freq_page,
  output logic [23:0]                    o_freq_offsets,
  output logic [XFER_ID_W-1:0]           o_freq_xfer,
  input  logic                           i_fcredit,
  input  logic                           i_fresp_valid,
  output logic                           o_fresp_ready,
  input  logic [REQ_ID_W-1:0]            i_fresp_id,
  input  logic [1:0]                     i_fresp_status,

  // sense streams
  input  logic [NUM_PORTS-1:0]           i_s_tvalid,
  output logic [NUM_PORTS-1:0]           o_s_tready,
  input  logic [NUM_PORTS*STREAM_W-1:0]  i_s_tdata,
  input  logic [NUM_PORTS-1:0]           i_s_tlast,
  input  logic [NUM_PORTS*XFER_ID_W-1:0] i_s_tuser
);

  localparam int NUM_PARAMS = NUM_CODES * NUM_VERSIONS;

  // unit resets
  logic rst_n_front;
  logic rst_n_host;
  logic rst_n_seq;
  logic rst_n_sense;
  logic rst_n_core [NUM_CORES];
  logic rst_n_common;

  // unit side of the port handshakes
  logic                 csr_awvalid;
  logic                 csr_wvalid;
  logic                 csr_bready;
  logic                 csr_arvalid;
  logic                 csr_rready;
  logic                 m_awready;
  logic                 m_wready;
  logic                 m_bvalid;
  logic                 m_arready;
  logic                 m_rvalid;
  logic                 freq_ready;
  logic                 fcredit;
  logic                 fresp_valid;
  logic [NUM_PORTS-1:0] s_tvalid;
  logic                 csr_awready;
  logic                 csr_wready;
  logic                 csr_bvalid;
  logic                 csr_arready;
  logic                 csr_rvalid;
  logic                 m_awvalid;
  logic                 m_wvalid;
  logic                 m_bready;
  logic                 m_arvalid;
  logic                 m_rready;
  logic                 irq;
  logic                 freq_valid;
  logic                 fresp_ready;
  logic [NUM_PORTS-1:0] s_tready;

  // register bus
  csr_req_t csr_req;
  csr_rsp_t csr_rsp_code;
  csr_rsp_t csr_rsp_mapper;
  csr_rsp_t csr_rsp_seq;
  csr_rsp_t csr_rsp_sense;
  csr_rsp_t csr_rsp_cal;
  csr_rsp_t csr_rsp_none;
  csr_rsp_t csr_rsp;
  config_t  config_regs;

  // host master clients
  logic       fetch_addr_valid;
  logic       fetch_addr_ready;
  axi_addr_t  fetch_addr;
  logic       fetch_data_valid;
  logic       fetch_data_ready;
  axi_rdata_t fetch_data;
  logic       cpl_addr_valid;
  logic       cpl_addr_ready;
  axi_addr_t  cpl_addr;
  logic       cpl_data_valid;
  logic       cpl_data_ready;
  axi_wdata_t cpl_data;
  logic       cpl_resp_valid;
  logic       cpl_resp_ready;
  logic [1:0] cpl_resp;
  logic       dma_addr_valid;
  logic       dma_addr_ready;
  axi_addr_t  dma_addr;
  logic       dma_data_valid;
  logic       dma_data_ready;
  axi_wdata_t dma_data;
  logic       dma_resp_valid;
  logic       dma_resp_ready;
  logic [1:0] dma_resp;

  // jobs and completions
  logic        job_valid;
  logic        job_ready;
  job_t        job;
  logic        cpl_valid;
  logic        cpl_ready;
  completion_t cpl;

  // code table
  logic         code_current_valid [NUM_CODES];
  version_t     code_current_version [NUM_CODES];
  logic         code_bind_valid;
  code_id_t     code_bind_code;
  version_t     code_bind_version;
  logic         code_release_valid;
  code_id_t     code_release_code;
  version_t     code_release_version;
  code_params_t code_params [NUM_PARAMS];
  logic         code_commit_irq;
  logic         cv_en [NUM_PORTS];
  code_id_t     cv_code [NUM_PORTS];
  version_t     cv_version [NUM_PORTS];
  logic [CIRC_W-1:0] cv_index [NUM_PORTS];
  logic          cv_valid [NUM_PORTS];
  column_entry_t cv_entry [NUM_PORTS];
  logic          sch_en;
  code_id_t      sch_code;
  version_t      sch_version;
  logic [CIRC_W-1:0] sch_index;
  logic          sch_valid;
  sched_entry_t  sch_entry;

  logic [RECIPES-1:0] recipe_valid;

  // slots and reports
  logic           slot_req_valid;
  logic           slot_req_ready;
  slot_request_t  slot_req;
  logic           slot_grant_valid;
  slot_grant_t    slot_grant;
  logic           slot_close_valid;
  slot_t          slot_close_slot;
  logic           slot_close_replica;
  logic           slot_free_valid;
  slot_t          slot_free_slot;
  logic           report_valid;
  logic           report_ready;
  ingest_report_t report;

  // soft-buffer read word, fanned out to the mapper and calibration
  logic [LANES-1:0] soft_rd_data [REPLICAS][PLANES];

  // dispatch and load
  logic        dispatch_valid;
  logic        dispatch_ready;
  decode_job_t dispatch;
  logic        load_valid;
  logic        load_ready;
  load_cmd_t   load;
  logic        load_rd_valid;
  logic        load_rd_ready;
  slot_t       load_rd_slot;
  column_t     load_rd_column;
  logic        load_rd_data_valid;
  logic        load_end_valid;
  slot_t       load_end_slot;
  core_t       load_end_core;
  logic        load_end_buffer;

  // core side
  logic                   core_wr_valid;
  core_t                  core_wr_core;
  logic                   core_wr_buffer;
  column_t                core_wr_column;
  logic [LANES*LLR_W-1:0] core_wr_llr;
  logic                   sched_wr_valid;
  core_t                  sched_wr_core;
  logic                   sched_wr_buffer;
  logic [CIRC_W-1:0]      sched_wr_addr;
  sched_entry_t           sched_wr_entry;
  logic                   start_valid [NUM_CORES];
  logic                   start_ready [NUM_CORES];
  decode_start_t          start [NUM_CORES];
  decode_job_t            buffer_job [NUM_CORES][2];
  logic                   done_valid [NUM_CORES];
  logic                   done_ready [NUM_CORES];
  decode_done_t           done [NUM_CORES];
  logic                   unload_valid [NUM_CORES];
  logic                   unload_buffer;
  column_t                unload_column;
  logic                   unload_data_valid [NUM_CORES];
  logic [LANES-1:0]       unload_data [NUM_CORES];
  logic                   release_valid;
  core_t                  release_core;
  logic                   release_buffer;
  logic                   core_load_valid [NUM_CORES];
  logic                   core_sched_valid [NUM_CORES];
  logic                   core_release_valid [NUM_CORES];

  // calibration
  logic             cal_hold_valid;
  slot_t            cal_hold_slot;
  logic             cal_release_valid;
  logic             alloc_release_valid;
  slot_t            alloc_release_slot;
  logic             cal_start;
  tag_t             cal_tag;
  slot_t            cal_slot;
  logic             cal_z256;
  logic             cal_column_valid;
  column_t          cal_column;
  logic [LANES-1:0] cal_data;
  logic             cal_crc_valid;
  logic             cal_crc_good;
  logic             cal_claimed;
  logic             cal_rd_valid;
  logic             cal_rd_ready;
  slot_t            cal_rd_slot;
  column_t          cal_rd_column;
  logic             cal_rd_data_valid;
  logic             cal_lock_req;
  logic             cal_lock_grant;
  logic             cal_wr_valid;
  class_t           cal_wr_class;
  ks_mapper_pkg::llr_table_t cal_wr_table;
  logic             cal_swap_valid;
  logic             cal_irq;
  logic             swap_pending;
  logic             track_valid;
  track_change_t    track_change;

  logic             dispatch_fire;

  // pass results
  logic         result_valid;
  logic         result_ready;
  pass_result_t result;

  ks_front_end #(
    .NUM_TAGS (NUM_TAGS),
    .NUM_CORES(NUM_CORES),
    .NUM_PORTS(NUM_PORTS),
    .NUM_SLOTS(NUM_SLOTS)
  ) u_front_end (
    .i_clk                 (i_clk),
    .i_rst_n               (rst_n_front),
    .i_csr_awvalid         (csr_awvalid),
    .o_csr_awready         (csr_awready),
    .i_csr_awaddr          (i_csr_awaddr),
    .i_csr_wvalid          (csr_wvalid),
    .o_csr_wready          (csr_wready),
    .i_csr_wdata           (i_csr_wdata),
    .i_csr_wstrb           (i_csr_wstrb),
    .o_csr_bvalid          (csr_bvalid),
    .i_csr_bready          (csr_bready),
    .o_csr_bresp           (o_csr_bresp),
    .i_csr_arvalid         (csr_arvalid),
    .o_csr_arready         (csr_arready),
    .i_csr_araddr          (i_csr_araddr),
    .o_csr_rvalid          (csr_rvalid),
    .i_csr_rready          (csr_rready),
    .o_csr_rdata           (o_csr_rdata),
    .o_csr_rresp           (o_csr_rresp),
    .o_csr_req             (csr_req),
    .i_csr_rsp             (csr_rsp),
    .o_config              (config_regs),
    .o_rd_addr_valid       (fetch_addr_valid),
    .i_rd_addr_ready       (fetch_addr_ready),
    .o_rd_addr             (fetch_addr),
    .i_rd_data_valid       (fetch_data_valid),
    .o_rd_data_ready       (fetch_data_ready),
    .i_rd_data             (fetch_data),
    .o_wr_addr_valid       (cpl_addr_valid),
    .i_wr_addr_ready       (cpl_addr_ready),
    .o_wr_addr             (cpl_addr),
    .o_wr_data_valid       (cpl_data_valid),
    .i_wr_data_ready       (cpl_data_ready),
    .o_wr_data             (cpl_data),
    .i_wr_resp_valid       (cpl_resp_valid),
    .o_wr_resp_ready       (cpl_resp_ready),
    .i_wr_resp             (cpl_resp),
    .o_job_valid           (job_valid),
    .i_job_ready           (job_ready),
    .o_job                 (job),
    .i_cpl_valid           (cpl_valid),
    .o_cpl_ready           (cpl_ready),
    .i_cpl                 (cpl),
    .i_code_current_valid  (code_current_valid),
    .i_code_current_version(code_current_version),
    .o_code_bind_valid     (code_bind_valid),
    .o_code_bind_code      (code_bind_code),
    .o_code_bind_version   (code_bind_version),
    .o_code_release_valid  (code_release_valid),
    .o_code_release_code   (code_release_code),
    .o_code_release_version(code_release_version),
    .i_recipe_valid        (recipe_valid),
    .i_event_irq           ({2'b00, cal_irq, code_commit_irq}),
    .o_irq                 (irq)
  );

  ks_host_master u_host_master (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n_host),
    .i_rd_addr_valid   (fetch_addr_valid),
    .o_rd_addr_ready   (fetch_addr_ready),
    .i_rd_addr         (fetch_addr),
    .o_rd_data_valid   (fetch_data_valid),
    .i_rd_data_ready   (fetch_data_ready),
    .o_rd_data         (fetch_data),
    .i_wr0_addr_valid  (cpl_addr_valid),
    .o_wr0_addr_ready  (cpl_addr_ready),
    .i_wr0_addr        (cpl_addr),
    .i_wr0_data_valid  (cpl_data_valid),
    .o_wr0_data_ready  (cpl_data_ready),
    .i_wr0_data        (cpl_data),
    .o_wr0_resp_valid  (cpl_resp_valid),
    .i_wr0_resp_ready  (cpl_resp_ready),
    .o_wr0_resp        (cpl_resp),
    .i_wr1_addr_valid  (dma_addr_valid),
    .o_wr1_addr_ready  (dma_addr_ready),
    .i_wr1_addr        (dma_addr),
    .i_wr1_data_valid  (dma_data_valid),
    .o_wr1_data_ready  (dma_data_ready),
    .i_wr1_data        (dma_data),
    .o_wr1_resp_valid  (dma_resp_valid),
    .i_wr1_resp_ready  (dma_resp_ready),
    .o_wr1_resp        (dma_resp),
    .o_m_awvalid       (m_awvalid),
    .i_m_awready       (m_awready),
    .o_m_awid          (o_m_awid),
    .o_m_awaddr        (o_m_awaddr),
    .o_m_awlen         (o_m_awlen),
    .o_m_awsize        (o_m_awsize),
    .o_m_awburst       (o_m_awburst),
    .o_m_wvalid        (m_wvalid),
    .i_m_wready        (m_wready),
    .o_m_wdata         (o_m_wdata),
    .o_m_wstrb         (o_m_wstrb),
    .o_m_wlast         (o_m_wlast),
    .i_m_bvalid        (m_bvalid),
    .o_m_bready        (m_bready),
    .i_m_bid           (i_m_bid),
    .i_m_bresp         (i_m_bresp),
    .o_m_arvalid       (m_arvalid),
    .i_m_arready       (m_arready),
    .o_m_arid          (o_m_arid),
    .o_m_araddr        (o_m_araddr),
    .o_m_arlen         (o_m_arlen),
    .o_m_arsize        (o_m_arsize),
    .o_m_arburst       (o_m_arburst),
    .i_m_rvalid        (m_rvalid),
    .o_m_rready        (m_rready),
    .i_m_rid           (i_m_rid),
    .i_m_rdata         (i_m_rdata),
    .i_m_rresp         (i_m_rresp),
    .i_m_rlast         (i_m_rlast)
  );

  ks_seq #(
    .NUM_TAGS     (NUM_TAGS),
    .NUM_SLOTS    (NUM_SLOTS),
    .FLASH_CREDITS(FLASH_CREDITS)
  ) u_seq (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n_seq),
    .i_job_valid       (job_valid),
    .o_job_ready       (job_ready),
    .i_job             (job),
    .o_cpl_valid       (cpl_valid),
    .i_cpl_ready       (cpl_ready),
    .o_cpl             (cpl),
    .o_freq_valid      (freq_valid),
    .i_freq_ready      (freq_ready),
    .o_freq_kind       (o_freq_kind),
    .o_freq_id         (o_freq_id),
    .o_freq_channel    (o_freq_channel),
    .o_freq_die        (o_freq_die),
    .o_freq_block      (o_freq_block),
    .o_freq_page       (o_freq_page),
    .o_freq_offsets    (o_freq_offsets),
    .o_freq_xfer       (o_freq_xfer),
    .i_fcredit         (fcredit),
    .i_fresp_valid     (fresp_valid),
    .o_fresp_ready     (fresp_ready),
    .i_fresp_id        (i_fresp_id),
    .i_fresp_status    (i_fresp_status),
    .o_slot_req_valid  (slot_req_valid),
    .i_slot_req_ready  (slot_req_ready),
    .o_slot_req        (slot_req),
    .i_slot_grant_valid(slot_grant_valid),
    .i_slot_grant      (slot_grant),
    .o_slot_close_valid(slot_close_valid),
    .o_slot_close_slot (slot_close_slot),
    .o_slot_close_replica(slot_close_replica),
    .o_slot_free_valid (slot_free_valid),
    .o_slot_free_slot  (slot_free_slot),
    .i_report_valid    (report_valid),
    .o_report_ready    (report_ready),
    .i_report          (report),
    .o_dispatch_valid  (dispatch_valid),
    .i_dispatch_ready  (dispatch_ready),
    .o_dispatch        (dispatch),
    .i_result_valid    (result_valid),
    .o_result_ready    (result_ready),
    .i_result          (result),
    .i_config          (config_regs),
    .i_track_valid     (track_valid),
    .i_track_change    (track_change),
    .i_csr_req         (csr_req),
    .o_csr_rsp         (csr_rsp_seq),
    .o_recipe_valid    (recipe_valid)
  );

  ks_code_table #(
    .NUM_PORTS(NUM_PORTS)
  ) u_code_table (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n_common),
    .i_csr_req        (csr_req),
    .o_csr_rsp        (csr_rsp_code),
    .o_current_valid  (code_current_valid),
    .o_current_version(code_current_version),
    .i_bind_valid     (code_bind_valid),
    .i_bind_code      (code_bind_code),
    .i_bind_version   (code_bind_version),
    .i_release_valid  (code_release_valid),
    .i_release_code   (code_release_code),
    .i_release_version(code_release_version),
    .o_params         (code_params),
    .i_cv_en          (cv_en),
    .i_cv_code        (cv_code),
    .i_cv_version     (cv_version),
    .i_cv_index       (cv_index),
    .o_cv_valid       (cv_valid),
    .o_cv_entry       (cv_entry),
    .i_sch_en         (sch_en),
    .i_sch_code       (sch_code),
    .i_sch_version    (sch_version),
    .i_sch_index      (sch_index),
    .o_sch_valid      (sch_valid),
    .o_sch_entry      (sch_entry),
    .o_commit_irq     (code_commit_irq)
  );

  ks_sense_path #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_SLOTS(NUM_SLOTS),
    .NUM_TAGS (NUM_TAGS)
  ) u_sense_path (
    .i_clk               (i_clk),
    .i_rst_n             (rst_n_sense),
    .i_s_tvalid          (s_tvalid),
    .o_s_tready          (s_tready),
    .i_s_tdata           (i_s_tdata),
    .i_s_tlast           (i_s_tlast),
    .i_s_tuser           (i_s_tuser),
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
    .i_load_end_valid    (alloc_release_valid),
    .i_load_end_slot     (alloc_release_slot),
    .o_cv_en             (cv_en),
    .o_cv_code           (cv_code),
    .o_cv_version        (cv_version),
    .o_cv_index          (cv_index),
    .i_cv_valid          (cv_valid),
    .i_cv_entry          (cv_entry),
    .i_params            (code_params),
    .i_cal_rd_valid      (cal_rd_valid),
    .o_cal_rd_ready      (cal_rd_ready),
    .i_cal_rd_slot       (cal_rd_slot),
    .i_cal_rd_column     (cal_rd_column),
    .o_cal_rd_data_valid (cal_rd_data_valid),
    .o_rd_data           (soft_rd_data),
    .i_csr_req           (csr_req),
    .o_csr_rsp           (csr_rsp_sense)
  );

  ks_dispatcher #(
    .NUM_CORES(NUM_CORES),
    .NUM_SLOTS(NUM_SLOTS)
  ) u_dispatcher (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n_common),
    .i_job_valid     (dispatch_valid),
    .o_job_ready     (dispatch_ready),
    .i_job           (dispatch),
    .i_params        (code_params),
    .o_load_valid    (load_valid),
    .i_load_ready    (load_ready),
    .o_load          (load),
    .i_load_end_valid(load_end_valid),
    .i_load_end_core (load_end_core),
    .i_load_end_buffer(load_end_buffer),
    .o_sch_en        (sch_en),
    .o_sch_code      (sch_code),
    .o_sch_version   (sch_version),
    .o_sch_index     (sch_index),
    .i_sch_valid     (sch_valid),
    .i_sch_entry     (sch_entry),
    .o_sched_wr_valid(sched_wr_valid),
    .o_sched_wr_core (sched_wr_core),
    .o_sched_wr_buffer(sched_wr_buffer),
    .o_sched_wr_addr (sched_wr_addr),
    .o_sched_wr_entry(sched_wr_entry),
    .o_start_valid   (start_valid),
    .i_start_ready   (start_ready),
    .o_start         (start),
    .o_buffer_job    (buffer_job),
    .i_release_valid (release_valid),
    .i_release_core  (release_core),
    .i_release_buffer(release_buffer)
  );

  ks_mapper u_mapper (
    .i_clk               (i_clk),
    .i_rst_n             (rst_n_common),
    .i_load_valid        (load_valid),
    .o_load_ready        (load_ready),
    .i_load              (load),
    .o_load_rd_valid     (load_rd_valid),
    .i_load_rd_ready     (load_rd_ready),
    .o_load_rd_slot      (load_rd_slot),
    .o_load_rd_column    (load_rd_column),
    .i_load_rd_data_valid(load_rd_data_valid),
    .i_rd_data           (soft_rd_data),
    .o_core_wr_valid     (core_wr_valid),
    .o_core_wr_core      (core_wr_core),
    .o_core_wr_buffer    (core_wr_buffer),
    .o_core_wr_column    (core_wr_column),
    .o_core_wr_llr       (core_wr_llr),
    .o_load_end_valid    (load_end_valid),
    .o_load_end_slot     (load_end_slot),
    .o_load_end_core     (load_end_core),
    .o_load_end_buffer   (load_end_buffer),
    .i_cal_lock_req      (cal_lock_req),
    .o_cal_lock_grant    (cal_lock_grant),
    .i_cal_wr_valid      (cal_wr_valid),
    .i_cal_wr_class      (cal_wr_class),
    .i_cal_wr_table      (cal_wr_table),
    .i_cal_swap_valid    (cal_swap_valid),
    .o_swap_pending      (swap_pending),
    .i_csr_req           (csr_req),
    .o_csr_rsp           (csr_rsp_mapper)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    ks_dec_core u_core (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_core[core]),
      .i_load_valid   (core_load_valid[core]),
      .i_load_buffer  (core_wr_buffer),
      .i_load_column  (core_wr_column),
      .i_load_llr     (core_wr_llr),
      .i_sched_valid  (core_sched_valid[core]),
      .i_sched_buffer (sched_wr_buffer),
      .i_sched_addr   (sched_wr_addr),
      .i_sched_entry  (sched_wr_entry),
      .i_start_valid  (start_valid[core]),
      .o_start_ready  (start_ready[core]),
      .i_start        (start[core]),
      .o_done_valid   (done_valid[core]),
      .i_done_ready   (done_ready[core]),
      .o_done         (done[core]),
      .i_unload_valid (unload_valid[core]),
      .i_unload_buffer(unload_buffer),
      .i_unload_column(unload_column),
      .o_unload_valid (unload_data_valid[core]),
      .o_unload_data  (unload_data[core]),
      .i_release_valid(core_release_valid[core]),
      .i_release_buffer(release_buffer)
    );
  end

  ks_writeback #(
    .NUM_CORES(NUM_CORES)
  ) u_writeback (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n_common),
    .i_done_valid     (done_valid),
    .o_done_ready     (done_ready),
    .i_done           (done),
    .i_buffer_job     (buffer_job),
    .i_params         (code_params),
    .o_unload_valid   (unload_valid),
    .o_unload_buffer  (unload_buffer),
    .o_unload_column  (unload_column),
    .i_unload_valid   (unload_data_valid),
    .i_unload_data    (unload_data),
    .o_wr_addr_valid  (dma_addr_valid),
    .i_wr_addr_ready  (dma_addr_ready),
    .o_wr_addr        (dma_addr),
    .o_wr_data_valid  (dma_data_valid),
    .i_wr_data_ready  (dma_data_ready),
    .o_wr_data        (dma_data),
    .i_wr_resp_valid  (dma_resp_valid),
    .o_wr_resp_ready  (dma_resp_ready),
    .i_wr_resp        (dma_resp),
    .o_result_valid   (result_valid),
    .i_result_ready   (result_ready),
    .o_result         (result),
    .o_release_valid  (release_valid),
    .o_release_core   (release_core),
    .o_release_buffer (release_buffer),
    .o_cal_start      (cal_start),
    .o_cal_tag        (cal_tag),
    .o_cal_slot       (cal_slot),
    .o_cal_z256       (cal_z256),
    .o_cal_column_valid(cal_column_valid),
    .o_cal_column     (cal_column),
    .o_cal_data       (cal_data),
    .o_cal_crc_valid  (cal_crc_valid),
    .o_cal_crc_good   (cal_crc_good),
    .i_cal_claimed    (cal_claimed)
  );

  ks_calib u_calib (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n_common),
    .i_dispatch_valid   (dispatch_fire),
    .i_dispatch         (dispatch),
    .o_hold_valid       (cal_hold_valid),
    .o_hold_slot        (cal_hold_slot),
    .o_release_valid    (cal_release_valid),
    .i_read_start       (cal_start),
    .i_read_tag         (cal_tag),
    .i_read_slot        (cal_slot),
    .i_read_z256        (cal_z256),
    .i_read_valid       (cal_column_valid),
    .i_read_column      (cal_column),
    .i_read_data        (cal_data),
    .i_crc_valid        (cal_crc_valid),
    .i_crc_good         (cal_crc_good),
    .o_claimed_read     (cal_claimed),
    .o_cal_rd_valid     (cal_rd_valid),
    .i_cal_rd_ready     (cal_rd_ready),
    .o_cal_rd_slot      (cal_rd_slot),
    .o_cal_rd_column    (cal_rd_column),
    .i_cal_rd_data_valid(cal_rd_data_valid),
    .i_rd_data          (soft_rd_data),
    .o_lock_req         (cal_lock_req),
    .i_lock_grant       (cal_lock_grant),
    .o_wr_valid         (cal_wr_valid),
    .o_wr_class         (cal_wr_class),
    .o_wr_table         (cal_wr_table),
    .o_swap_valid       (cal_swap_valid),
    .i_swap_pending     (swap_pending),
    .o_track_valid      (track_valid),
    .o_track_change     (track_change),
    .o_irq              (cal_irq),
    .i_csr_req          (csr_req),
    .o_csr_rsp          (csr_rsp_cal)
  );

  // the claimed slot goes back to the allocator after its count
  ks_cal_hold u_cal_hold (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n_common),
    .i_hold_valid    (cal_hold_valid),
    .i_hold_slot     (cal_hold_slot),
    .i_release_valid (cal_release_valid),
    .i_load_end_valid(load_end_valid),
    .i_load_end_slot (load_end_slot),
    .o_release_valid (alloc_release_valid),
    .o_release_slot  (alloc_release_slot)
  );

  // regions without a unit
  ks_csr_absent u_csr_absent (
    .i_clk    (i_clk),
    .i_rst_n  (rst_n_common),
    .i_csr_req(csr_req),
    .o_csr_rsp(csr_rsp_none)
  );

  ks_top_glue #(
    .NUM_CORES(NUM_CORES),
    .NUM_PORTS(NUM_PORTS)
  ) u_glue (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .o_rst_n_front     (rst_n_front),
    .o_rst_n_host      (rst_n_host),
    .o_rst_n_seq       (rst_n_seq),
    .o_rst_n_sense     (rst_n_sense),
    .o_rst_n_core      (rst_n_core),
    .o_rst_n_common    (rst_n_common),
    .i_csr_awvalid     (i_csr_awvalid),
    .i_csr_wvalid      (i_csr_wvalid),
    .i_csr_bready      (i_csr_bready),
    .i_csr_arvalid     (i_csr_arvalid),
    .i_csr_rready      (i_csr_rready),
    .i_m_awready       (i_m_awready),
    .i_m_wready        (i_m_wready),
    .i_m_bvalid        (i_m_bvalid),
    .i_m_arready       (i_m_arready),
    .i_m_rvalid        (i_m_rvalid),
    .i_freq_ready      (i_freq_ready),
    .i_fcredit         (i_fcredit),
    .i_fresp_valid     (i_fresp_valid),
    .i_s_tvalid        (i_s_tvalid),
    .o_csr_awvalid     (csr_awvalid),
    .o_csr_wvalid      (csr_wvalid),
    .o_csr_bready      (csr_bready),
    .o_csr_arvalid     (csr_arvalid),
    .o_csr_rready      (csr_rready),
    .o_m_awready       (m_awready),
    .o_m_wready        (m_wready),
    .o_m_bvalid        (m_bvalid),
    .o_m_arready       (m_arready),
    .o_m_rvalid        (m_rvalid),
    .o_freq_ready      (freq_ready),
    .o_fcredit         (fcredit),
    .o_fresp_valid     (fresp_valid),
    .o_s_tvalid        (s_tvalid),
    .i_unit_csr_awready(csr_awready),
    .i_unit_csr_wready (csr_wready),
    .i_unit_csr_bvalid (csr_bvalid),
    .i_unit_csr_arready(csr_arready),
    .i_unit_csr_rvalid (csr_rvalid),
    .i_unit_m_awvalid  (m_awvalid),
    .i_unit_m_wvalid   (m_wvalid),
    .i_unit_m_bready   (m_bready),
    .i_unit_m_arvalid  (m_arvalid),
    .i_unit_m_rready   (m_rready),
    .i_unit_irq        (irq),
    .i_unit_freq_valid (freq_valid),
    .i_unit_fresp_ready(fresp_ready),
    .i_unit_s_tready   (s_tready),
    .o_csr_awready     (o_csr_awready),
    .o_csr_wready      (o_csr_wready),
    .o_csr_bvalid      (o_csr_bvalid),
    .o_csr_arready     (o_csr_arready),
    .o_csr_rvalid      (o_csr_rvalid),
    .o_m_awvalid       (o_m_awvalid),
    .o_m_wvalid        (o_m_wvalid),
    .o_m_bready        (o_m_bready),
    .o_m_arvalid       (o_m_arvalid),
    .o_m_rready        (o_m_rready),
    .o_irq             (o_irq),
    .o_freq_valid      (o_freq_valid),
    .o_fresp_ready     (o_fresp_ready),
    .o_s_tready        (o_s_tready),
    .i_csr_rsp_code    (csr_rsp_code),
    .i_csr_rsp_mapper  (csr_rsp_mapper),
    .i_csr_rsp_seq     (csr_rsp_seq),
    .i_csr_rsp_sense   (csr_rsp_sense),
    .i_csr_rsp_cal     (csr_rsp_cal),
    .i_csr_rsp_none    (csr_rsp_none),
    .o_csr_rsp         (csr_rsp),
    .i_load_valid      (core_wr_valid),
    .i_load_core       (core_wr_core),
    .i_sched_valid     (sched_wr_valid),
    .i_sched_core      (sched_wr_core),
    .i_release_valid   (release_valid),
    .i_release_core    (release_core),
    .o_load_valid      (core_load_valid),
    .o_sched_valid     (core_sched_valid),
    .o_release_valid   (core_release_valid),
    .i_dispatch_valid  (dispatch_valid),
    .i_dispatch_ready  (dispatch_ready),
    .o_dispatch_fire   (dispatch_fire)
  );

`ifndef SYNTHESIS
  // Calibration reads only the slot it holds, under the generation of the claimed frame, so a
  // slot that was released and granted again is never read.
  logic [SLOTS_MAX-1:0] slot_live_r;
  gen_t                 slot_gen_r [SLOTS_MAX];
  slot_t                claim_slot_r;
  gen_t                 claim_gen_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_common) begin
      slot_live_r <= '0;
    end else begin
      if (alloc_release_valid) slot_live_r[alloc_release_slot] <= 1'b0;
      if (slot_free_valid) slot_live_r[slot_free_slot] <= 1'b0;
      if (slot_grant_valid) slot_live_r[slot_grant.slot] <= 1'b1;
    end
    if (slot_grant_valid) slot_gen_r[slot_grant.slot] <= slot_grant.gen;
    if (cal_hold_valid) begin
      claim_slot_r <= cal_hold_slot;
      claim_gen_r  <= slot_gen_r[cal_hold_slot];
    end
  end

  cal_reads_held_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n_common)
    cal_rd_valid |-> cal_rd_slot == claim_slot_r && slot_live_r[cal_rd_slot] &&
    slot_gen_r[cal_rd_slot] == claim_gen_r);
`endif

endmodule
