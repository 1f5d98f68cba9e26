module ks_dec_read
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_read_valid,
    input  logic                   i_read_first,
    input  edge_addr_t             i_read_address,
    input  row_t                   i_read_row,
    input  logic                   i_old_first,
    input  index_t                 i_old_position,
    input  logic                   i_old_zero,
    input  logic                   i_min_valid,
    input  logic                   i_min_first,
    input  index_t                 i_min_position,
    input  logic                   i_write_valid,
    input  logic                   i_write_last,
    input  edge_addr_t             i_write_address,
    input  row_t                   i_write_row,
    input  post_vec_t              i_aligned,
    output post_vec_t              o_push_q,
    output logic       [LANES-1:0] o_push_hard,
    output logic                   o_handoff_valid,
    output check_vec_t             o_handoff_state,
    output logic       [LANES-1:0] o_handoff_parity
);

  localparam int CHECK_W = $bits(check_vec_t);

  // message signs of every edge and check state of every layer
  logic       [LANES-1:0] sign_rd_data;
  logic                   sign_wr_en_r;
  edge_addr_t             sign_wr_addr_r;
  logic       [LANES-1:0] sign_wr_data_r;
  check_vec_t             check_rd_data;
  logic                   check_wr_en_r;
  row_t                   check_wr_addr_r;
  check_vec_t             check_wr_data_r;

  ks_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(CIRC_MAX)
  ) u_signs (
      .i_clk    (i_clk),
      .i_wr_en  (sign_wr_en_r),
      .i_wr_addr(sign_wr_addr_r),
      .i_wr_data(sign_wr_data_r),
      .i_rd_en  (i_read_valid),
      .i_rd_addr(i_read_address),
      .o_rd_data(sign_rd_data)
  );

  logic [CHECK_W-1:0] check_rd_bits;

  assign check_rd_data = check_vec_t'(check_rd_bits);

  ks_ram_1r1w #(
      .WIDTH(CHECK_W),
      .DEPTH(MB_MAX)
  ) u_check (
      .i_clk    (i_clk),
      .i_wr_en  (check_wr_en_r),
      .i_wr_addr(check_wr_addr_r),
      .i_wr_data(CHECK_W'(check_wr_data_r)),
      .i_rd_en  (i_read_valid && i_read_first),
      .i_rd_addr(i_read_row),
      .o_rd_data(check_rd_bits)
  );

  // old messages, held for the whole layer
  check_vec_t             old_state_r;
  logic       [LANES-1:0] old_sign_r;
  index_t                 position6_r  [GROUPS];
  logic                   zero6_r      [GROUPS];
  msg_t                   old_message_r[ LANES];

  always_ff @(posedge i_clk) begin
    if (i_old_first) old_state_r <= check_rd_data;
    old_sign_r <= sign_rd_data;
    for (int g = 0; g < GROUPS; g++) begin
      position6_r[g] <= i_old_position;
      zero6_r[g] <= i_old_zero;
    end
  end

  // stored messages count as zero in the first iteration
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      old_message_r[k] <= zero6_r[k/GROUP_LANES] ? msg_t'(0) :
          rebuild(old_state_r[k], old_sign_r[k], position6_r[k/GROUP_LANES]);
    end
  end

  // q of each lane
  post_vec_t             q_r;
  logic      [LANES-1:0] hard_r;
  logic                  valid8_r   [GROUPS];
  logic                  first8_r   [GROUPS];
  index_t                position8_r[GROUPS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      q_r[k] <= sub_message(i_aligned[k], old_message_r[k]);
      hard_r[k] <= negative(i_aligned[k]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      first8_r[g] <= i_min_first;
      position8_r[g] <= i_min_position;
      if (!i_rst_n || i_flush) valid8_r[g] <= 1'b0;
      else valid8_r[g] <= i_min_valid;
    end
  end

  // serial minimum search and check parity
  check_vec_t             acc_r;
  check_vec_t             acc_nxt;
  logic       [LANES-1:0] parity_r;
  logic       [LANES-1:0] parity_nxt;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      acc_nxt[k] = min_update(
        first8_r[k/GROUP_LANES] ? CHECK_INIT : acc_r[k],
        clip_magnitude(
          q_r[k]
        ),
        negative(
          q_r[k]
        ),
        position8_r[k/GROUP_LANES]
      );
      parity_nxt[k] = (first8_r[k/GROUP_LANES] ? 1'b0 : parity_r[k]) ^ hard_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (valid8_r[k/GROUP_LANES]) begin
        acc_r[k] <= acc_nxt[k];
        parity_r[k] <= parity_nxt[k];
      end
    end
  end

  assign o_push_q = q_r;
  assign o_push_hard = hard_r;
  assign o_handoff_valid = i_write_valid && i_write_last;
  assign o_handoff_state = acc_nxt;
  assign o_handoff_parity = parity_nxt;

  // new signs and the final check state
  always_ff @(posedge i_clk) begin
    sign_wr_addr_r <= i_write_address;
    for (int k = 0; k < LANES; k++) sign_wr_data_r[k] <= negative(q_r[k]);
    check_wr_addr_r <= i_write_row;
    check_wr_data_r <= acc_nxt;
    if (!i_rst_n) begin
      sign_wr_en_r  <= 1'b0;
      check_wr_en_r <= 1'b0;
    end else begin
      sign_wr_en_r  <= i_write_valid;
      check_wr_en_r <= o_handoff_valid;
    end
  end

`ifndef SYNTHESIS
  // the next read of a layer's check state or of an edge's signs comes after its write
  a_check_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_read_valid && i_read_first && check_wr_en_r && i_read_row == check_wr_addr_r));

  a_sign_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_read_valid && sign_wr_en_r && i_read_address == sign_wr_addr_r));

  a_lane_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) valid8_r[0] == i_write_valid);
`endif

endmodule
