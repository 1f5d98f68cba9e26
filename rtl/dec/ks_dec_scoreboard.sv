module ks_dec_scoreboard
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush,
    input  column_t i_lookup_column,
    output logic    o_pending,
    output layer_t  o_reader,
    input  logic    i_set_valid,
    input  column_t i_set_column,
    input  layer_t  i_set_layer,
    input  logic    i_clear_valid,
    input  column_t i_clear_column,
    input  layer_t  i_clear_layer
);

  // youngest reader of each column that has not yet written it
  logic   pending_r[NB_MAX];
  layer_t reader_r [NB_MAX];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NB_MAX; c++) begin
      if (i_set_valid && i_set_column == column_t'(c)) reader_r[c] <= i_set_layer;

      if (!i_rst_n || i_flush) begin
        pending_r[c] <= 1'b0;
      end else if (i_set_valid && i_set_column == column_t'(c)) begin
        pending_r[c] <= 1'b1;
      end else if (i_clear_valid && i_clear_column == column_t'(c) && reader_r[c] == i_clear_layer) begin
        pending_r[c] <= 1'b0;
      end
    end
  end

  always_comb begin
    o_pending = 1'b0;
    o_reader  = '0;
    for (int c = 0; c < NB_MAX; c++) begin
      if (i_lookup_column == column_t'(c)) begin
        o_pending = pending_r[c];
        o_reader  = reader_r[c];
      end
    end
  end

`ifndef SYNTHESIS
  // The flush follows the last commit of a decode, and a flush term here would skip that commit.
  a_clear_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> pending_r[i_clear_column]);

  a_columns_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_set_valid |-> i_set_column < column_t'(NB_MAX))
      and (i_clear_valid |-> i_clear_column < column_t'(NB_MAX)));
`endif

endmodule
