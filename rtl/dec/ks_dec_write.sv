module ks_dec_write
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_z256,
    input  logic          [   ROW_W:0] i_mb,
    input  logic                       i_lookahead,
    input  logic                       i_handoff_valid,
    input  degree_t                    i_handoff_degree,
    input  layer_t                     i_handoff_layer,
    input  logic          [SLICES-1:0] i_parity,
    input  logic          [SLICES-1:0] i_flip,
    input  logic                       i_fifo_nonempty,
    output logic                       o_pop,
    input  write_tag_t                 i_pop_tag,
    output logic                       o_commit_valid,
    output logic          [SLICES-1:0] o_slice_commit,
    output column_t                    o_commit_column,
    output shift_t                     o_commit_shift,
    output layer_t                     o_commit_layer,
    output write_stages_t              o_stages,
    output shift_t                     o_stage4_shift,
    output shift_t                     o_stage5_shift,
    output logic                       o_finish_valid,
    output logic                       o_finish_converged,
    output iter_t                      o_finish_iterations
);

  localparam int CREDIT_W = DEGREE_W + 2;

  // Slices above Z carry no data. A slice never straddles a Z of 128, so the mask is applied to
  // whole slices, here and nowhere else.
  logic [SLICES-1:0] slice_valid;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice_valid
    assign slice_valid[s] = i_z256 || s < SLICES / 2;
  end

  // Pops of a layer may start up to two cycles before its hand-off, which the lookahead signals,
  // so that its first edge reaches the rebuild stage right after the write-phase register loads.
  logic signed [CREDIT_W-1:0] credit_r;
  logic        [         3:1] pop_r;

  assign o_pop = i_fifo_nonempty && (credit_r > 0 || i_lookahead);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      credit_r <= '0;
      pop_r <= '0;
    end else begin
      credit_r <= credit_r + (i_handoff_valid ? signed'(CREDIT_W'(i_handoff_degree)) : CREDIT_W'(0))
          - signed'(CREDIT_W'(o_pop));
      pop_r <= {pop_r[2:1], o_pop};
    end
  end

  // Each slice reports the OR of its lanes' check failures two cycles after the hand-off. The
  // reduction across slices must stay an OR, since an XOR would let two failing slices cancel.
  logic syndrome_bad_r;

  always_ff @(posedge i_clk) syndrome_bad_r <= |(i_parity & slice_valid);

  // tags of the new-posterior stage
  logic       valid3;
  write_tag_t tag3_r;

  assign valid3 = pop_r[3];

  always_ff @(posedge i_clk) tag3_r <= i_pop_tag;

  write_tag_t tag4_r;
  logic       valid4_r;
  logic       syndrome_bad4_r;

  always_ff @(posedge i_clk) begin
    tag4_r <= tag3_r;
    syndrome_bad4_r <= syndrome_bad_r;
    if (!i_rst_n || i_flush) valid4_r <= 1'b0;
    else valid4_r <= valid3;
  end

  // flipped hard decisions, one bit from each slice's W5 register
  write_tag_t tag5_r;
  logic       valid5_r;
  logic       syndrome_bad5_r;

  always_ff @(posedge i_clk) begin
    tag5_r <= tag4_r;
    syndrome_bad5_r <= syndrome_bad4_r;
    if (!i_rst_n || i_flush) valid5_r <= 1'b0;
    else valid5_r <= valid4_r;
  end

  // stop verdict at the last edge of each layer
  logic           layer_flip_r;
  logic [ROW_W:0] clean_run_r;
  logic           layer_flip;
  logic           clean;
  logic [ROW_W:0] clean_run_nxt;
  logic           converged;

  assign layer_flip = layer_flip_r || |(i_flip & slice_valid);
  assign clean = !syndrome_bad5_r && !layer_flip;
  assign clean_run_nxt = clean ? clean_run_r + 1'b1 : '0;
  assign converged = clean && clean_run_nxt == i_mb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      layer_flip_r <= 1'b0;
      clean_run_r  <= '0;
    end else if (valid5_r) begin
      layer_flip_r <= tag5_r.last ? 1'b0 : layer_flip;
      if (tag5_r.last) clean_run_r <= clean_run_nxt;
    end
  end

  column_t              column6_r;
  shift_t               shift6_r;
  layer_t               layer6_r;
  iter_t                iteration6_r;
  logic                 valid6_r;
  logic                 final6_r;
  logic                 converged6_r;
  logic                 squash_r;
  logic                 commit6_r;
  logic    [SLICES-1:0] slice_commit6_r;
  logic                 commit_nxt;

  // The stop verdict of a layer reaches W6 with the layer's last write. Every write behind it
  // belongs to a later layer and is squashed. The commit is decided a cycle ahead, so that it
  // leaves for the slices' write registers from registers of its own, one copy per slice.
  assign commit_nxt = valid5_r && !squash_r && !o_finish_valid;

  always_ff @(posedge i_clk) begin
    column6_r <= tag5_r.column;
    shift6_r <= tag5_r.shift;
    layer6_r <= tag5_r.layer;
    iteration6_r <= tag5_r.iteration;
    final6_r <= tag5_r.last && (converged || tag5_r.final_layer);
    converged6_r <= tag5_r.last && converged;
    if (!i_rst_n || i_flush) begin
      valid6_r <= 1'b0;
      commit6_r <= 1'b0;
      slice_commit6_r <= '0;
    end else begin
      valid6_r <= valid5_r;
      commit6_r <= commit_nxt;
      slice_commit6_r <= {SLICES{commit_nxt}};
    end
  end

  assign o_commit_valid = commit6_r;
  assign o_slice_commit = slice_commit6_r;
  assign o_commit_column = column6_r;
  assign o_commit_shift = shift6_r;
  assign o_commit_layer = layer6_r;
  assign o_finish_valid = o_commit_valid && final6_r;
  assign o_finish_converged = converged6_r;
  assign o_finish_iterations = iteration6_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) squash_r <= 1'b0;
    else if (o_finish_valid) squash_r <= 1'b1;
  end

  // writes that a read may forward from
  assign o_stages[2] = '{valid: pop_r[2], column: i_pop_tag.column, layer: i_pop_tag.layer};
  assign o_stages[3] = '{valid: valid3, column: tag3_r.column, layer: tag3_r.layer};
  assign o_stages[4] = '{valid: valid4_r, column: tag4_r.column, layer: tag4_r.layer};
  assign o_stages[5] = '{valid: valid5_r, column: tag5_r.column, layer: tag5_r.layer};
  assign o_stages[6] = '{valid: valid6_r, column: column6_r, layer: layer6_r};
  assign o_stage4_shift = tag4_r.shift;
  assign o_stage5_shift = tag5_r.shift;

`ifndef SYNTHESIS
  // every edge at the rebuild stage belongs to the layer in the write-phase register
  layer_t                wp_layer_r;
  logic   [DEGREE_W-1:0] wp_remaining_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wp_remaining_r <= '0;
    end else if (i_handoff_valid) begin
      wp_layer_r <= i_handoff_layer;
      wp_remaining_r <= i_handoff_degree;
    end else if (valid3) begin
      wp_remaining_r <= wp_remaining_r - 1'b1;
    end
  end

  a_rebuild_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid3 |-> wp_remaining_r != '0 && tag3_r.layer == wp_layer_r);

  a_handoff_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_handoff_valid |-> wp_remaining_r == '0 || (wp_remaining_r == 1 && valid3));

  a_early_pops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) credit_r >= -3);

  a_commit_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slice_commit == {SLICES{o_commit_valid}});

  // Keep the flush out of these two. It rises in the cycle after every stop, and disable iff takes
  // current values, so a flush term would cancel every attempt that starts in the stop cycle.
  a_finish_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_finish_valid |=> !o_commit_valid);

  a_commit_unsquashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid == (valid6_r && !squash_r));
`endif

endmodule
