module ks_dec_write
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_z256,
    input  logic          [  ROW_W:0] i_mb,
    input  logic                      i_lookahead,
    input  logic                      i_handoff_valid,
    input  degree_t                   i_handoff_degree,
    input  layer_t                    i_handoff_layer,
    input  check_vec_t                i_handoff_state,
    input  logic          [LANES-1:0] i_handoff_parity,
    input  logic                      i_fifo_nonempty,
    output logic                      o_pop,
    input  write_tag_t                i_pop_tag,
    input  q_entry_t                  i_pop_entry,
    output logic                      o_commit_valid,
    output column_t                   o_commit_column,
    output shift_t                    o_commit_shift,
    output layer_t                    o_commit_layer,
    output post_vec_t                 o_commit_data,
    output write_stages_t             o_stages,
    output post_vec_t                 o_stage4_data,
    output shift_t                    o_stage4_shift,
    output post_vec_t                 o_stage5_data,
    output shift_t                    o_stage5_shift,
    output logic                      o_finish_valid,
    output logic                      o_finish_converged,
    output iter_t                     o_finish_iterations
);

  localparam int CREDIT_W = DEGREE_W + 2;

  logic [LANES-1:0] lane_valid;

  for (genvar k = 0; k < LANES; k++) begin : g_lane_valid
    assign lane_valid[k] = i_z256 || k < HALF_LANES;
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

  // write-phase register
  check_vec_t              wp_state_r;
  logic       [ LANES-1:0] wp_parity_r;
  logic       [GROUPS-1:0] syndrome_group_r;
  logic                    syndrome_bad_r;

  always_ff @(posedge i_clk) begin
    if (i_handoff_valid) begin
      wp_state_r  <= i_handoff_state;
      wp_parity_r <= i_handoff_parity;
    end
    for (int g = 0; g < GROUPS; g++) begin
      syndrome_group_r[g] <= |(wp_parity_r[g*GROUP_LANES+:GROUP_LANES]
          & lane_valid[g*GROUP_LANES+:GROUP_LANES]);
    end
    syndrome_bad_r <= |syndrome_group_r;
  end

  // new messages and posteriors
  logic       valid3;
  write_tag_t tag3_r;
  post_vec_t  p_new;

  assign valid3 = pop_r[3];

  always_ff @(posedge i_clk) tag3_r <= i_pop_tag;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      p_new[k] = add_message(
        i_pop_entry.q[k],
        rebuild(
          wp_state_r[k], negative(i_pop_entry.q[k]), i_pop_entry.position[k/GROUP_LANES])
      );
    end
  end

  post_vec_t              p4_r;
  logic       [LANES-1:0] hard4_r;
  write_tag_t             tag4_r;
  logic                   valid4_r;
  logic                   syndrome_bad4_r;

  always_ff @(posedge i_clk) begin
    p4_r <= p_new;
    hard4_r <= i_pop_entry.hard;
    tag4_r <= tag3_r;
    syndrome_bad4_r <= syndrome_bad_r;
    if (!i_rst_n || i_flush) valid4_r <= 1'b0;
    else valid4_r <= valid3;
  end

  // flipped hard decisions
  post_vec_t               p5_r;
  write_tag_t              tag5_r;
  logic                    valid5_r;
  logic                    syndrome_bad5_r;
  logic       [GROUPS-1:0] flip_group5_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_LANES-1:0] flips;
      for (int i = 0; i < GROUP_LANES; i++) begin
        flips[i] = negative(p4_r[g*GROUP_LANES+i]) != hard4_r[g*GROUP_LANES+i];
      end
      flip_group5_r[g] <= |(flips & lane_valid[g*GROUP_LANES+:GROUP_LANES]);
    end
    p5_r <= p4_r;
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

  assign layer_flip = layer_flip_r || |flip_group5_r;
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

  post_vec_t p6_r;
  column_t   column6_r;
  shift_t    shift6_r;
  layer_t    layer6_r;
  iter_t     iteration6_r;
  logic      valid6_r;
  logic      final6_r;
  logic      converged6_r;
  logic      squash_r;

  always_ff @(posedge i_clk) begin
    p6_r <= p5_r;
    column6_r <= tag5_r.column;
    shift6_r <= tag5_r.shift;
    layer6_r <= tag5_r.layer;
    iteration6_r <= tag5_r.iteration;
    final6_r <= tag5_r.last && (converged || tag5_r.final_layer);
    converged6_r <= tag5_r.last && converged;
    if (!i_rst_n || i_flush) valid6_r <= 1'b0;
    else valid6_r <= valid5_r;
  end

  // The stop verdict of a layer reaches this stage with the layer's last write. Every write
  // behind it belongs to a later layer and is squashed.
  assign o_commit_valid = valid6_r && !squash_r;
  assign o_commit_column = column6_r;
  assign o_commit_shift = shift6_r;
  assign o_commit_layer = layer6_r;
  assign o_commit_data = p6_r;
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
  assign o_stage4_data = p4_r;
  assign o_stage4_shift = tag4_r.shift;
  assign o_stage5_data = p5_r;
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

  a_finish_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_finish_valid |=> !o_commit_valid);
`endif

endmodule
