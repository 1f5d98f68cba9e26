module ks_dec_scoreboard
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush,
    input  column_t i_stay_column,
    input  column_t i_next_column,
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
  logic   pending_kept[NB_MAX];

  always_comb begin
    for (int c = 0; c < NB_MAX; c++) begin
      pending_kept[c] = pending_r[c]
          && !(i_clear_valid && i_clear_column == column_t'(c) && reader_r[c] == i_clear_layer);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NB_MAX; c++) begin
      if (i_set_valid && i_set_column == column_t'(c)) reader_r[c] <= i_set_layer;

      if (!i_rst_n || i_flush) begin
        pending_r[c] <= 1'b0;
      end else if (i_set_valid && i_set_column == column_t'(c)) begin
        pending_r[c] <= 1'b1;
      end else begin
        pending_r[c] <= pending_kept[c];
      end
    end
  end

  // The lookup is registered for the column that the schedule head will hold in the next cycle,
  // so the issue decision starts from a flop. Both candidate heads are looked up with this cycle's
  // set and clear applied, and the issue only picks one of them.
  logic   stay_pending;
  layer_t stay_reader;
  logic   next_pending;
  layer_t next_reader;
  logic   lookup_pending_r;
  layer_t lookup_reader_r;

  // Indexed reads, so that synthesis builds balanced multiplexers. A loop of compares was built
  // as a chain through all 160 columns in the large build.
  always_comb begin
    stay_pending = pending_kept[column_in_range(i_stay_column)];
    stay_reader  = reader_r[column_in_range(i_stay_column)];
    next_pending = pending_kept[column_in_range(i_next_column)];
    next_reader  = reader_r[column_in_range(i_next_column)];
    if (i_next_column == i_set_column) begin
      next_pending = 1'b1;
      next_reader  = i_set_layer;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_reader_r <= i_set_valid ? next_reader : stay_reader;
    if (!i_rst_n || i_flush) lookup_pending_r <= 1'b0;
    else lookup_pending_r <= i_set_valid ? next_pending : stay_pending;
  end

  assign o_pending = lookup_pending_r;
  assign o_reader  = lookup_reader_r;

`ifndef SYNTHESIS
  // The flush follows the last commit of a decode, and a flush term here would skip that commit.
  a_clear_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> pending_r[i_clear_column]);

  a_columns_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_set_valid |-> i_set_column < column_t'(NB_MAX))
      and (i_clear_valid |-> i_clear_column < column_t'(NB_MAX)));

  // the set column is the current head, whose entry the registered lookup must match
  a_lookup_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown(i_set_column) && i_set_column < column_t'(NB_MAX)
      |-> o_pending == pending_r[i_set_column]
          && (!o_pending || o_reader == reader_r[i_set_column]));
`endif

endmodule
