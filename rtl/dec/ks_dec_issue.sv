module ks_dec_issue
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_start,
    input  logic          i_run,
    input  logic          i_flush,
    input  iter_t         i_budget,
    input  logic          i_head_valid,
    input  sched_entry_t  i_head_entry,
    input  edge_addr_t    i_head_address,
    input  logic          i_head_wrap,
    input  degree_t       i_head_degree,
    input  column_t       i_stay_column,
    input  column_t       i_next_column,
    output logic          o_pop,
    input  logic          i_clear_valid,
    input  column_t       i_clear_column,
    input  layer_t        i_clear_layer,
    input  write_stages_t i_write_stages,
    output logic          o_edge_valid,
    output edge_t         o_edge
);

  // The write-phase register serves one layer at a time. A layer of degree d holds it for
  // max(d, WRITE_SLOTS_MIN) cycles after its hand-off, so the next layer may not issue its last
  // edge earlier than that many cycles after this one's.
  localparam int WRITE_SLOTS_MIN = 4;

  index_t  position_r;
  layer_t  layer_r;
  iter_t   iteration_r;
  degree_t handoff_wait_r;
  logic    issued_all_r;
  logic    pending;
  layer_t  reader;
  logic    first;
  logic    handoff_ok;
  logic    issue;
  logic    layer_end;
  logic    iteration_end;
  logic    final_layer;
  degree_t degree;

  ks_dec_scoreboard u_scoreboard (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_stay_column  (i_stay_column),
      .i_next_column  (i_next_column),
      .o_pending      (pending),
      .o_reader       (reader),
      .i_set_valid    (issue),
      .i_set_column   (i_head_entry.column),
      .i_set_layer    (layer_r),
      .i_clear_valid  (i_clear_valid),
      .i_clear_column (i_clear_column),
      .i_clear_layer  (i_clear_layer)
  );

  // A column with a pending write is read from the write phase once the youngest reader's write
  // has reached W2, so that it is in a register of the write phase when the read reaches I2.
  logic     [FORWARD_LAST:FORWARD_FIRST] hit;
  logic                                  ready;
  forward_e                              forward;

  always_comb begin
    forward = FORWARD_NONE;
    for (int k = FORWARD_FIRST; k <= FORWARD_LAST; k++) begin
      hit[k] = i_write_stages[k].valid && i_write_stages[k].column == i_head_entry.column
          && i_write_stages[k].layer == reader;
      if (pending && hit[k]) forward = forward_e'(k);
    end
  end

  assign ready = !pending || forward != FORWARD_NONE;

  // issue decision
  assign first = position_r == '0;
  assign handoff_ok = !first || handoff_wait_r < i_head_degree;
  assign issue = i_run && !i_start && i_head_valid && !issued_all_r && ready && handoff_ok;
  assign o_pop = issue;

  assign layer_end = i_head_entry.last;
  assign iteration_end = layer_end && i_head_wrap;
  assign final_layer = iteration_end && iteration_r == i_budget - 1'b1;
  assign degree = degree_t'(position_r) + 1'b1;

  // layer and iteration counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      position_r <= '0;
      layer_r <= '0;
      iteration_r <= '0;
      handoff_wait_r <= '0;
      issued_all_r <= 1'b0;
    end else begin
      if (issue && layer_end) begin
        handoff_wait_r <= (degree > degree_t'(WRITE_SLOTS_MIN) ? degree : degree_t'(WRITE_SLOTS_MIN)) - 1'b1;
      end else if (handoff_wait_r != '0) begin
        handoff_wait_r <= handoff_wait_r - 1'b1;
      end

      if (issue) begin
        position_r <= layer_end ? '0 : position_r + 1'b1;
        if (layer_end) layer_r <= layer_r + 1'b1;
        if (iteration_end) iteration_r <= iteration_r + 1'b1;
        if (final_layer) issued_all_r <= 1'b1;
      end
    end
  end

  // edge register
  always_ff @(posedge i_clk) begin
    o_edge <= '{
        column: i_head_entry.column,
        shift: i_head_entry.shift,
        row: i_head_entry.row,
        address: i_head_address,
        position: position_r,
        first: first,
        last: layer_end,
        layer: layer_r,
        iteration: iteration_r,
        final_layer: final_layer,
        forward: forward
    };
    if (!i_rst_n || i_flush) o_edge_valid <= 1'b0;
    else o_edge_valid <= issue;
  end

`ifndef SYNTHESIS
  // a layer writes each column once, so at most one write in flight can be the youngest reader's
  a_one_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) $onehot0(hit));

  a_forward_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && pending |-> forward != FORWARD_NONE);

  a_layer_degree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> degree <= i_head_degree && (layer_end == (degree == i_head_degree)));

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_budget != '0);
`endif

endmodule
