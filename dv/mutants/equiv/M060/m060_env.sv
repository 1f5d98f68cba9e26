module m060_env
  import ks_pkg::*;
  import ks_code_pkg::*;
#(
    parameter int NUM_PORTS = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  csr_req_t                   i_csr_req,
    output csr_rsp_t                   o_csr_rsp,
    output logic                       o_current_valid  [             NUM_CODES],
    output version_t                   o_current_version[             NUM_CODES],
    input  logic                       i_bind_valid,
    input  code_id_t                   i_bind_code,
    input  version_t                   i_bind_version,
    input  logic                       i_release_valid,
    input  code_id_t                   i_release_code,
    input  version_t                   i_release_version,
    output code_params_t               o_params         [NUM_CODES*NUM_VERSIONS],
    input  logic                       i_cv_en          [             NUM_PORTS],
    input  code_id_t                   i_cv_code        [             NUM_PORTS],
    input  version_t                   i_cv_version     [             NUM_PORTS],
    input  logic          [CIRC_W-1:0] i_cv_index       [             NUM_PORTS],
    output logic                       o_cv_valid       [             NUM_PORTS],
    output column_entry_t              o_cv_entry       [             NUM_PORTS],
    input  logic                       i_sch_en,
    input  code_id_t                   i_sch_code,
    input  version_t                   i_sch_version,
    input  logic          [CIRC_W-1:0] i_sch_index,
    output logic                       o_sch_valid,
    output sched_entry_t               o_sch_entry,
    output logic                       o_commit_irq
);

  csr_req_t request;
  csr_req_t held_r;
  logic     hold_r;

  // The bus master holds a request of this region, unchanged, until the code table acknowledges
  // it. Any other input sequence is left free.
  assign request = hold_r ? held_r : i_csr_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= 1'b0;
    else hold_r <= request.valid && request.addr[CSR_ADDR_W-1-:4] == REGION_CODE && !o_csr_rsp.ack;
    held_r <= request;
  end

  ks_code_table #(
      .NUM_PORTS(NUM_PORTS)
  ) code_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_req        (request),
      .o_csr_rsp        (o_csr_rsp),
      .o_current_valid  (o_current_valid),
      .o_current_version(o_current_version),
      .i_bind_valid     (i_bind_valid),
      .i_bind_code      (i_bind_code),
      .i_bind_version   (i_bind_version),
      .i_release_valid  (i_release_valid),
      .i_release_code   (i_release_code),
      .i_release_version(i_release_version),
      .o_params         (o_params),
      .i_cv_en          (i_cv_en),
      .i_cv_code        (i_cv_code),
      .i_cv_version     (i_cv_version),
      .i_cv_index       (i_cv_index),
      .o_cv_valid       (o_cv_valid),
      .o_cv_entry       (o_cv_entry),
      .i_sch_en         (i_sch_en),
      .i_sch_code       (i_sch_code),
      .i_sch_version    (i_sch_version),
      .i_sch_index      (i_sch_index),
      .o_sch_valid      (o_sch_valid),
      .o_sch_entry      (o_sch_entry),
      .o_commit_irq     (o_commit_irq)
  );

endmodule
