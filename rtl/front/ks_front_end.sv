module ks_front_end
  import ks_pkg::*;
  import ks_front_pkg::*;
#(
    parameter int NUM_TAGS  = 128,
    parameter int NUM_CORES = 4,
    parameter int NUM_PORTS = 4,
    parameter int NUM_SLOTS = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_csr_awvalid,
    output logic                           o_csr_awready,
    input  logic        [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                           i_csr_wvalid,
    output logic                           o_csr_wready,
    input  logic        [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic        [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                           o_csr_bvalid,
    input  logic                           i_csr_bready,
    output logic        [             1:0] o_csr_bresp,
    input  logic                           i_csr_arvalid,
    output logic                           o_csr_arready,
    input  logic        [  CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                           o_csr_rvalid,
    input  logic                           i_csr_rready,
    output logic        [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic        [             1:0] o_csr_rresp,
    output csr_req_t                       o_csr_req,
    input  csr_rsp_t                       i_csr_rsp,
    output config_t                        o_config,
    output logic                           o_rd_addr_valid,
    input  logic                           i_rd_addr_ready,
    output axi_addr_t                      o_rd_addr,
    input  logic                           i_rd_data_valid,
    output logic                           o_rd_data_ready,
    input  axi_rdata_t                     i_rd_data,
    output logic                           o_wr_addr_valid,
    input  logic                           i_wr_addr_ready,
    output axi_addr_t                      o_wr_addr,
    output logic                           o_wr_data_valid,
    input  logic                           i_wr_data_ready,
    output axi_wdata_t                     o_wr_data,
    input  logic                           i_wr_resp_valid,
    output logic                           o_wr_resp_ready,
    input  logic        [             1:0] i_wr_resp,
    output logic                           o_job_valid,
    input  logic                           i_job_ready,
    output job_t                           o_job,
    input  logic                           i_cpl_valid,
    output logic                           o_cpl_ready,
    input  completion_t                    i_cpl,
    input  logic                           i_code_current_valid  [NUM_CODES],
    input  version_t                       i_code_current_version[NUM_CODES],
    output logic                           o_code_bind_valid,
    output code_id_t                       o_code_bind_code,
    output version_t                       o_code_bind_version,
    output logic                           o_code_release_valid,
    output code_id_t                       o_code_release_code,
    output version_t                       o_code_release_version,
    input  logic        [     RECIPES-1:0] i_recipe_valid,
    input  logic        [             3:0] i_event_irq,
    output logic                           o_irq
);

  localparam int BUSY_COUNT_W = $clog2(NUM_TAGS + 1);
  localparam logic [31:0] BUILD = {
    3'b0, 5'(NUM_SLOTS), 4'b0, 4'(NUM_PORTS), 8'(NUM_TAGS), 4'b0, 4'(NUM_CORES)
  };

  // register slave
  logic                  local_valid;
  logic                  local_write;
  logic [           9:0] local_addr;
  logic [CSR_DATA_W-1:0] local_wdata;
  logic [CSR_DATA_W-1:0] local_rdata;
  logic                  local_error;

  ks_front_csr csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_csr_awvalid(i_csr_awvalid),
      .o_csr_awready(o_csr_awready),
      .i_csr_awaddr (i_csr_awaddr),
      .i_csr_wvalid (i_csr_wvalid),
      .o_csr_wready (o_csr_wready),
      .i_csr_wdata  (i_csr_wdata),
      .i_csr_wstrb  (i_csr_wstrb),
      .o_csr_bvalid (o_csr_bvalid),
      .i_csr_bready (i_csr_bready),
      .o_csr_bresp  (o_csr_bresp),
      .i_csr_arvalid(i_csr_arvalid),
      .o_csr_arready(o_csr_arready),
      .i_csr_araddr (i_csr_araddr),
      .o_csr_rvalid (o_csr_rvalid),
      .i_csr_rready (i_csr_rready),
      .o_csr_rdata  (o_csr_rdata),
      .o_csr_rresp  (o_csr_rresp),
      .o_csr_req    (o_csr_req),
      .i_csr_rsp    (i_csr_rsp),
      .o_local_valid(local_valid),
      .o_local_write(local_write),
      .o_local_addr (local_addr),
      .o_local_wdata(local_wdata),
      .i_local_rdata(local_rdata),
      .i_local_error(local_error)
  );

  // registers
  logic                           sq_enable_r;
  logic                           cq_enable_r;
  logic        [    IRQ_BITS-1:0] irq_status_r;
  logic        [    IRQ_BITS-1:0] irq_enable_r;
  logic        [    IRQ_BITS-1:0] irq_event;
  logic        [            31:6] sq_base_low_r;
  logic        [            31:0] sq_base_high_r;
  ring_size_t                     sq_size_r;
  ring_index_t                    sq_tail_r;
  logic        [            31:5] cq_base_low_r;
  logic        [            31:0] cq_base_high_r;
  ring_size_t                     cq_size_r;
  ring_index_t                    cq_head_r;
  iter_t                          iter_default_r;
  iter_t                          iter_max_r;
  logic        [            31:0] timeout_r;
  zcount_t                        erased_threshold_r;
  sweight_t                       garbage_threshold_r;
  sweight_t                       weight_threshold1_r;
  sweight_t                       weight_threshold2_r;
  sweight_t                       weight_threshold3_r;
  logic        [            31:0] jobs_accepted_r;
  logic        [            31:0] jobs_rejected_r;
  logic        [            31:0] jobs_completed_r;

  // engine state seen in registers
  ring_index_t                    sq_head;
  ring_index_t                    fetch_error_index;
  logic                           sq_halted;
  logic                           fetch_error;
  logic                           fetch_busy;
  ring_index_t                    cq_tail;
  logic                           cq_phase;
  logic                           cq_halted;
  logic                           written;
  logic                           post_error;
  logic                           post_busy;
  logic                           check_busy;
  logic                           accepted;
  logic                           rejected;
  logic        [BUSY_COUNT_W-1:0] busy_count;
  logic                           idle;

  // write strobes
  logic                           write;
  logic                           write_ok;
  logic                           sq_ring_reset;
  logic                           cq_ring_reset;
  logic                           resume_fetch;
  logic                           resume_post;

  assign write = local_valid && local_write;
  assign write_ok = write && !local_error;
  assign sq_ring_reset = write_ok && (local_addr == REG_SQ_BASE_LO || local_addr == REG_SQ_BASE_HI
      || local_addr == REG_SQ_SIZE);
  assign cq_ring_reset = write_ok && (local_addr == REG_CQ_BASE_LO || local_addr == REG_CQ_BASE_HI
      || local_addr == REG_CQ_SIZE);
  assign resume_fetch = write_ok && local_addr == REG_HALT_CLEAR && local_wdata[0];
  assign resume_post = write_ok && local_addr == REG_HALT_CLEAR && local_wdata[1];
  assign idle = busy_count == '0 && !fetch_busy && !check_busy && !post_busy;

  function automatic ring_size_t ring_size(input ring_size_t value);
    if (value < RING_LOG2_MIN) return RING_LOG2_MIN;
    if (value > RING_LOG2_MAX) return RING_LOG2_MAX;
    return value;
  endfunction

  function automatic iter_t at_least_one(input iter_t value);
    return (value == '0) ? iter_t'(1) : value;
  endfunction

  // read mux and access errors
  always_comb begin
    local_rdata = '0;
    local_error = 1'b0;
    case (local_addr)
      REG_ID: local_rdata = BLOCK_ID;
      REG_BUILD: local_rdata = BUILD;
      REG_CTRL: local_rdata = 32'({cq_enable_r, sq_enable_r});
      REG_STATUS: local_rdata = 32'({idle, cq_halted, sq_halted});
      REG_IRQ_STATUS: local_rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE: local_rdata = 32'(irq_enable_r);
      REG_FETCH_ERR_INDEX: local_rdata = 32'(fetch_error_index);
      REG_HALT_CLEAR: local_rdata = '0;
      REG_SQ_BASE_LO: begin
        local_rdata = {sq_base_low_r, 6'b0};
        local_error = local_write && sq_enable_r;
      end
      REG_SQ_BASE_HI: begin
        local_rdata = sq_base_high_r;
        local_error = local_write && sq_enable_r;
      end
      REG_SQ_SIZE: begin
        local_rdata = 32'(sq_size_r);
        local_error = local_write && sq_enable_r;
      end
      REG_SQ_TAIL: local_rdata = 32'(sq_tail_r);
      REG_SQ_HEAD: local_rdata = 32'(sq_head);
      REG_CQ_BASE_LO: begin
        local_rdata = {cq_base_low_r, 5'b0};
        local_error = local_write && cq_enable_r;
      end
      REG_CQ_BASE_HI: begin
        local_rdata = cq_base_high_r;
        local_error = local_write && cq_enable_r;
      end
      REG_CQ_SIZE: begin
        local_rdata = 32'(cq_size_r);
        local_error = local_write && cq_enable_r;
      end
      REG_CQ_HEAD: local_rdata = 32'(cq_head_r);
      REG_CQ_TAIL: local_rdata = 32'(cq_tail);
      REG_CQ_PHASE: local_rdata = 32'(cq_phase);
      REG_ITER_DEFAULT: local_rdata = 32'(iter_default_r);
      REG_ITER_MAX: local_rdata = 32'(iter_max_r);
      REG_TIMEOUT: local_rdata = timeout_r;
      REG_ERASED_THRESHOLD: local_rdata = 32'(erased_threshold_r);
      REG_GARBAGE_THRESHOLD: local_rdata = 32'(garbage_threshold_r);
      REG_WEIGHT_THRESHOLD1: local_rdata = 32'(weight_threshold1_r);
      REG_WEIGHT_THRESHOLD2: local_rdata = 32'(weight_threshold2_r);
      REG_WEIGHT_THRESHOLD3: local_rdata = 32'(weight_threshold3_r);
      REG_JOBS_ACCEPTED: local_rdata = jobs_accepted_r;
      REG_JOBS_REJECTED: local_rdata = jobs_rejected_r;
      REG_JOBS_COMPLETED: local_rdata = jobs_completed_r;
      default: local_error = 1'b1;
    endcase
  end

  // interrupt sources
  assign irq_event[IRQ_COMPLETION] = written;
  assign irq_event[IRQ_FETCH_ERROR] = fetch_error;
  assign irq_event[IRQ_COMPLETION_ERROR] = post_error;
  assign irq_event[IRQ_CODE_COMMIT] = i_event_irq[0];
  assign irq_event[IRQ_CALIBRATION] = i_event_irq[1];

  // No unit raises event bits 3:2 yet.
  logic [1:0] event_irq_unused;
  assign event_irq_unused = i_event_irq[3:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_enable_r         <= 1'b0;
      cq_enable_r         <= 1'b0;
      irq_status_r        <= '0;
      irq_enable_r        <= '0;
      sq_base_low_r       <= '0;
      sq_base_high_r      <= '0;
      sq_size_r           <= RING_SIZE_RESET;
      sq_tail_r           <= '0;
      cq_base_low_r       <= '0;
      cq_base_high_r      <= '0;
      cq_size_r           <= RING_SIZE_RESET;
      cq_head_r           <= '0;
      iter_default_r      <= ITER_DEFAULT_RESET;
      iter_max_r          <= ITER_MAX_RESET;
      timeout_r           <= TIMEOUT_RESET;
      erased_threshold_r  <= ERASED_THRESHOLD_RESET;
      garbage_threshold_r <= GARBAGE_THRESHOLD_RESET;
      weight_threshold1_r <= WEIGHT_THRESHOLD1_RESET;
      weight_threshold2_r <= WEIGHT_THRESHOLD2_RESET;
      weight_threshold3_r <= WEIGHT_THRESHOLD3_RESET;
      jobs_accepted_r     <= '0;
      jobs_rejected_r     <= '0;
      jobs_completed_r    <= '0;
    end else begin
      // a source event wins over a clear in the same cycle
      if (write_ok && local_addr == REG_IRQ_STATUS)
        irq_status_r <= (irq_status_r & ~local_wdata[IRQ_BITS-1:0]) | irq_event;
      else irq_status_r <= irq_status_r | irq_event;

      if (write_ok) begin
        case (local_addr)
          REG_CTRL: begin
            sq_enable_r <= local_wdata[0];
            cq_enable_r <= local_wdata[1];
          end
          REG_IRQ_ENABLE: irq_enable_r <= local_wdata[IRQ_BITS-1:0];
          REG_SQ_BASE_LO: sq_base_low_r <= local_wdata[31:6];
          REG_SQ_BASE_HI: sq_base_high_r <= local_wdata;
          REG_SQ_SIZE: sq_size_r <= ring_size(local_wdata[RING_SIZE_W-1:0]);
          REG_SQ_TAIL: sq_tail_r <= local_wdata[RING_INDEX_W-1:0];
          REG_CQ_BASE_LO: cq_base_low_r <= local_wdata[31:5];
          REG_CQ_BASE_HI: cq_base_high_r <= local_wdata;
          REG_CQ_SIZE: cq_size_r <= ring_size(local_wdata[RING_SIZE_W-1:0]);
          REG_CQ_HEAD: cq_head_r <= local_wdata[RING_INDEX_W-1:0];
          REG_ITER_DEFAULT: iter_default_r <= at_least_one(local_wdata[ITER_W-1:0]);
          REG_ITER_MAX: iter_max_r <= at_least_one(local_wdata[ITER_W-1:0]);
          REG_TIMEOUT: timeout_r <= (local_wdata < TIMEOUT_MIN) ? TIMEOUT_MIN : local_wdata;
          REG_ERASED_THRESHOLD: erased_threshold_r <= local_wdata[ZC_W-1:0];
          REG_GARBAGE_THRESHOLD: garbage_threshold_r <= local_wdata[SW_W-1:0];
          REG_WEIGHT_THRESHOLD1: weight_threshold1_r <= local_wdata[SW_W-1:0];
          REG_WEIGHT_THRESHOLD2: weight_threshold2_r <= local_wdata[SW_W-1:0];
          REG_WEIGHT_THRESHOLD3: weight_threshold3_r <= local_wdata[SW_W-1:0];
          default: ;
        endcase
      end

      if (accepted) jobs_accepted_r <= jobs_accepted_r + 1'b1;
      if (rejected) jobs_rejected_r <= jobs_rejected_r + 1'b1;
      if (written) jobs_completed_r <= jobs_completed_r + 1'b1;
    end
  end

  assign o_irq = (irq_status_r & irq_enable_r) != '0 && i_rst_n;

  assign o_config = '{
          timeout: timeout_r,
          erased_threshold: erased_threshold_r,
          garbage_threshold: garbage_threshold_r,
          weight_threshold1: weight_threshold1_r,
          weight_threshold2: weight_threshold2_r,
          weight_threshold3: weight_threshold3_r
      };

  // submission ring
  logic        desc_valid;
  logic        desc_ready;
  descriptor_t desc;

  ks_front_fetch fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (sq_enable_r),
      .i_base         ({sq_base_high_r, sq_base_low_r[31:6]}),
      .i_size         (sq_size_r),
      .i_tail         (sq_tail_r),
      .i_ring_reset   (sq_ring_reset),
      .i_resume       (resume_fetch),
      .o_head         (sq_head),
      .o_halted       (sq_halted),
      .o_error        (fetch_error),
      .o_error_index  (fetch_error_index),
      .o_busy         (fetch_busy),
      .o_rd_addr_valid(o_rd_addr_valid),
      .i_rd_addr_ready(i_rd_addr_ready),
      .o_rd_addr      (o_rd_addr),
      .i_rd_data_valid(i_rd_data_valid),
      .o_rd_data_ready(o_rd_data_ready),
      .i_rd_data      (i_rd_data),
      .o_desc_valid   (desc_valid),
      .i_desc_ready   (desc_ready),
      .o_desc         (desc)
  );

  // descriptor checks and the tag table
  tag_t     lookup_tag;
  logic     lookup_busy;
  logic     acquire;
  code_id_t acquire_code;
  version_t acquire_version;
  logic     reject_valid;
  logic     reject_ready;
  record_t  reject;
  logic     release_valid;
  tag_t     release_tag;
  code_id_t release_code;
  version_t release_version;

  ks_front_check #(
      .NUM_TAGS(NUM_TAGS)
  ) check (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_desc_valid          (desc_valid),
      .o_desc_ready          (desc_ready),
      .i_desc                (desc),
      .o_lookup_tag          (lookup_tag),
      .i_lookup_busy         (lookup_busy),
      .o_acquire_valid       (acquire),
      .o_acquire_code        (acquire_code),
      .o_acquire_version     (acquire_version),
      .i_code_current_valid  (i_code_current_valid),
      .i_code_current_version(i_code_current_version),
      .i_recipe_valid        (i_recipe_valid),
      .i_iter_default        (iter_default_r),
      .i_iter_max            (iter_max_r),
      .o_job_valid           (o_job_valid),
      .i_job_ready           (i_job_ready),
      .o_job                 (o_job),
      .o_bind_valid          (o_code_bind_valid),
      .o_bind_code           (o_code_bind_code),
      .o_bind_version        (o_code_bind_version),
      .o_reject_valid        (reject_valid),
      .i_reject_ready        (reject_ready),
      .o_reject              (reject),
      .o_accepted            (accepted),
      .o_busy                (check_busy)
  );

  assign rejected = reject_valid;

  ks_tag_table #(
      .NUM_TAGS(NUM_TAGS)
  ) tags (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lookup_tag     (lookup_tag),
      .o_lookup_busy    (lookup_busy),
      .i_acquire_valid  (acquire),
      .i_acquire_tag    (lookup_tag),
      .i_acquire_code   (acquire_code),
      .i_acquire_version(acquire_version),
      .i_release_valid  (release_valid),
      .i_release_tag    (release_tag),
      .o_release_code   (release_code),
      .o_release_version(release_version),
      .o_busy_count     (busy_count)
  );

  // completion queue and posting
  ks_front_post #(
      .NUM_TAGS(NUM_TAGS)
  ) posting (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cpl_valid           (i_cpl_valid),
      .o_cpl_ready           (o_cpl_ready),
      .i_cpl                 (i_cpl),
      .i_reject_valid        (reject_valid),
      .o_reject_ready        (reject_ready),
      .i_reject              (reject),
      .o_release_valid       (release_valid),
      .o_release_tag         (release_tag),
      .i_release_code        (release_code),
      .i_release_version     (release_version),
      .o_code_release_valid  (o_code_release_valid),
      .o_code_release_code   (o_code_release_code),
      .o_code_release_version(o_code_release_version),
      .i_enable              (cq_enable_r),
      .i_base                ({cq_base_high_r, cq_base_low_r[31:5]}),
      .i_size                (cq_size_r),
      .i_head                (cq_head_r),
      .i_ring_reset          (cq_ring_reset),
      .i_resume              (resume_post),
      .o_tail                (cq_tail),
      .o_phase               (cq_phase),
      .o_halted              (cq_halted),
      .o_written             (written),
      .o_error               (post_error),
      .o_busy                (post_busy),
      .o_wr_addr_valid       (o_wr_addr_valid),
      .i_wr_addr_ready       (i_wr_addr_ready),
      .o_wr_addr             (o_wr_addr),
      .o_wr_data_valid       (o_wr_data_valid),
      .i_wr_data_ready       (i_wr_data_ready),
      .o_wr_data             (o_wr_data),
      .i_wr_resp_valid       (i_wr_resp_valid),
      .o_wr_resp_ready       (o_wr_resp_ready),
      .i_wr_resp             (i_wr_resp)
  );

`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == ((irq_status_r & irq_enable_r) != '0));
  a_ring_writes_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_ring_reset |-> !sq_enable_r);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);
`endif

endmodule
