module ks_csr_slave
  import ks_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  csr_req_t                  i_csr_req,
    output csr_rsp_t                  o_csr_rsp,
    input  logic                      i_selected,
    input  logic                      i_ready,
    output logic                      o_access,
    input  logic                      i_respond,
    input  logic                      i_error,
    input  logic     [CSR_DATA_W-1:0] i_rdata
);

  logic                  ack_r;
  logic                  error_r;
  logic [CSR_DATA_W-1:0] rdata_r;

  // The master holds a request until it is answered and drops it by the end of the acknowledge
  // cycle, so no access starts in that cycle.
  assign o_access = i_csr_req.valid && i_selected && i_ready && !ack_r;

  // a write or an error returns zero data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      error_r <= 1'b0;
      rdata_r <= '0;
    end else begin
      ack_r   <= i_respond;
      error_r <= i_respond && i_error;
      rdata_r <= i_respond && !i_error && !i_csr_req.write ? i_rdata : '0;
    end
  end

  assign o_csr_rsp = '{ack: ack_r && i_rst_n, error: error_r, rdata: rdata_r};

`ifndef SYNTHESIS
  // every answer belongs to exactly one access
  logic waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) waiting_r <= 1'b0;
    else if (i_respond) waiting_r <= 1'b0;
    else if (o_access) waiting_r <= 1'b1;
  end

  a_answer_after_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_respond |-> waiting_r || o_access);
  a_no_access_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r |-> !o_access);
  a_respond_to_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_respond |-> i_csr_req.valid && i_selected && !ack_r);
  // the write data of a read may change
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_csr_req.valid && i_selected && !ack_r && !i_respond |=> i_csr_req.valid
      && $stable(
      {i_csr_req.write, i_csr_req.addr}
  ) && (!i_csr_req.write || $stable(
      i_csr_req.wdata
  )));
  a_one_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r);
  a_response_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ack_r |-> !error_r && rdata_r == '0);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_csr_rsp.ack);
`endif

endmodule
