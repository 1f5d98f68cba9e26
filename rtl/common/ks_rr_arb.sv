module ks_rr_arb #(
    parameter  int N           = 4,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [          N-1:0] i_request,
    input  logic                   i_advance,
    output logic [          N-1:0] o_grant,
    output logic [INDEX_WIDTH-1:0] o_grant_index,
    output logic                   o_grant_valid
);

  // requesters above the last winner
  logic [N-1:0] above_r;
  logic [N-1:0] above_requests;
  logic [N-1:0] candidates;

  assign above_requests = i_request & above_r;
  assign candidates     = (above_requests != '0) ? above_requests : i_request;
  assign o_grant        = candidates & (~candidates + 1'b1);
  assign o_grant_valid  = i_request != '0;

  // priority moves past the winner only once its grant is used
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) above_r <= '1;
    else if (i_advance && o_grant_valid) above_r <= ~(o_grant | (o_grant - 1'b1));
  end

  ks_onehot_enc #(
      .N(N)
  ) encode (
      .i_onehot(o_grant),
      .o_index (o_grant_index)
  );

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid == (o_grant != '0));
  a_advance_with_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_grant_valid);
`endif

endmodule
