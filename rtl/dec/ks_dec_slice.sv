module ks_dec_slice
  import ks_pkg::*;
  import ks_dec_pkg::*;
#(
    parameter  int Q_DEPTH   = 80,
    localparam int POINTER_W = $clog2(Q_DEPTH)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_load_valid,
    input  logic                                     i_load_buffer,
    input  column_t                                  i_load_column,
    input  logic        [SLICE_LANES-1:0][LLR_W-1:0] i_load_llr,
    input  logic                                     i_flush,
    input  logic                                     i_current,
    input  logic                                     i_issue_valid,
    input  forward_e                                 i_issue_forward,
    input  column_t                                  i_issue_column,
    output slice_post_t                              o_source,
    input  slice_post_t                              i_aligned,
    input  logic                                     i_read_valid,
    input  logic                                     i_read_first,
    input  edge_addr_t                               i_read_address,
    input  row_t                                     i_read_row,
    input  logic                                     i_old_first,
    input  index_t                                   i_old_position,
    input  logic                                     i_old_zero,
    input  logic                                     i_min_valid,
    input  logic                                     i_min_first,
    input  logic                                     i_min_last,
    input  index_t                                   i_min_position,
    input  logic                                     i_write_valid,
    input  edge_addr_t                               i_write_address,
    input  row_t                                     i_write_row,
    input  logic        [  POINTER_W-1:0]            i_push_pointer,
    input  logic                                     i_pop,
    input  logic        [  POINTER_W-1:0]            i_pop_pointer,
    output logic                                     o_parity,
    output logic                                     o_flip,
    input  logic                                     i_commit_valid,
    input  column_t                                  i_commit_column,
    input  logic                                     i_unload_valid,
    input  logic                                     i_unload_buffer,
    input  column_t                                  i_unload_column,
    output logic        [SLICE_LANES-1:0]            o_unload_hard
);

  localparam int COLUMN_ADDR_W = $clog2(NB_MAX);
  localparam int CHECK_W = $bits(slice_check_t);

  // write phase registers that reads may forward from
  slice_post_t p4_r;
  slice_post_t p5_r;
  slice_post_t p6_r;
  slice_post_t written_data;

  // posterior buffers
  slice_post_t read_data       [2];
  slice_post_t wr_data         [2];
  logic        read_buffer_r;
  logic        unload_buffer_r;
  logic        ram_read;

  assign ram_read = i_issue_valid && i_issue_forward == FORWARD_NONE;

  for (genvar b = 0; b < 2; b++) begin : g_buffers
    logic                                 wr_en_r;
    logic        [     COLUMN_ADDR_W-1:0] wr_addr_r;
    slice_post_t                          wr_data_r;
    logic                                 load;
    logic                                 commit;
    logic                                 decode_read;
    logic                                 unload_read;
    logic                                 rd_en;
    logic        [     COLUMN_ADDR_W-1:0] rd_addr;
    logic        [SLICE_LANES*POST_W-1:0] read_bits;

    assign read_data[b] = slice_post_t'(read_bits);
    assign wr_data[b] = wr_data_r;

    assign load = i_load_valid && i_load_buffer == (b != 0);
    assign commit = i_commit_valid && i_current == (b != 0);
    assign decode_read = ram_read && i_current == (b != 0);
    assign unload_read = i_unload_valid && i_unload_buffer == (b != 0);
    assign rd_en = decode_read || unload_read;
    assign rd_addr = COLUMN_ADDR_W'(decode_read ? i_issue_column : i_unload_column);

    // write registers
    always_ff @(posedge i_clk) begin
      if (load) begin
        wr_addr_r <= COLUMN_ADDR_W'(i_load_column);
        for (int k = 0; k < SLICE_LANES; k++) wr_data_r[k] <= post_t'(signed'(i_load_llr[k]));
      end else begin
        wr_addr_r <= COLUMN_ADDR_W'(i_commit_column);
        wr_data_r <= p6_r;
      end
      if (!i_rst_n) wr_en_r <= 1'b0;
      else wr_en_r <= load || commit;
    end

    ks_ram_1r1w #(
        .WIDTH(SLICE_LANES * POST_W),
        .DEPTH(NB_MAX)
    ) u_posterior (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(unsigned'(wr_data_r)),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(read_bits)
    );

`ifndef SYNTHESIS
    a_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load && commit));

    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(decode_read && unload_read));

    // a read in the cycle of the write to its column would return the old posterior
    a_read_after_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(rd_en && wr_en_r && rd_addr == wr_addr_r));
`endif
  end

  always_ff @(posedge i_clk) begin
    read_buffer_r   <= i_current;
    unload_buffer_r <= i_unload_buffer;
  end

  // A buffer being decoded takes no loads, so its write register holds the commit of the cycle
  // before, whether that commit was valid or not.
  assign written_data = wr_data[i_current];

  // unload hard decisions, registered at the shifter input
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLICE_LANES; k++)
    o_unload_hard[k] <= negative(read_data[unload_buffer_r][k]);
  end

  // forward capture in I1
  slice_post_t captured_r;
  logic        direct_r   [SLICE_GROUPS];
  logic        from_ram_r [SLICE_GROUPS];
  slice_post_t source;

  always_ff @(posedge i_clk) begin
    case (i_issue_forward)
      FORWARD_W3: captured_r <= p4_r;
      FORWARD_W4: captured_r <= p5_r;
      FORWARD_W5: captured_r <= p6_r;
      FORWARD_W6: captured_r <= written_data;
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < SLICE_GROUPS; g++) begin
      if (!i_rst_n || i_flush) begin
        direct_r[g]   <= 1'b0;
        from_ram_r[g] <= 1'b1;
      end else begin
        direct_r[g]   <= i_issue_valid && i_issue_forward == FORWARD_W2;
        from_ram_r[g] <= !i_issue_valid || i_issue_forward == FORWARD_NONE;
      end
    end
  end

  // source select in I2, registered at the shifter input
  always_comb begin
    for (int k = 0; k < SLICE_LANES; k++) begin
      if (from_ram_r[k/GROUP_LANES]) source[k] = read_data[read_buffer_r][k];
      else if (direct_r[k/GROUP_LANES]) source[k] = p4_r[k];
      else source[k] = captured_r[k];
    end
  end

  always_ff @(posedge i_clk) o_source <= source;

  // message signs of every edge and check state of every layer
  logic         [SLICE_LANES-1:0] sign_rd_data;
  logic                           sign_wr_en_r;
  edge_addr_t                     sign_wr_addr_r;
  logic         [SLICE_LANES-1:0] sign_wr_data_r;
  logic         [    CHECK_W-1:0] check_rd_bits;
  slice_check_t                   check_rd_data;
  logic                           check_wr_en_r;
  row_t                           check_wr_addr_r;
  slice_check_t                   check_wr_data_r;

  assign check_rd_data = slice_check_t'(check_rd_bits);

  ks_ram_1r1w #(
      .WIDTH(SLICE_LANES),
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
  slice_check_t                   old_state_r;
  logic         [SLICE_LANES-1:0] old_sign_r;
  index_t                         position6_r  [SLICE_GROUPS];
  logic                           zero6_r      [SLICE_GROUPS];
  msg_t                           old_message_r[ SLICE_LANES];

  always_ff @(posedge i_clk) begin
    if (i_old_first) old_state_r <= check_rd_data;
    old_sign_r <= sign_rd_data;
    for (int g = 0; g < SLICE_GROUPS; g++) begin
      position6_r[g] <= i_old_position;
      zero6_r[g] <= i_old_zero;
    end
  end

  // stored messages count as zero in the first iteration
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLICE_LANES; k++) begin
      old_message_r[k] <= zero6_r[k/GROUP_LANES] ? msg_t'(0) :
          rebuild(old_state_r[k], old_sign_r[k], position6_r[k/GROUP_LANES]);
    end
  end

  // q of each lane
  slice_post_t                   q_r;
  logic        [SLICE_LANES-1:0] hard_r;
  logic                          valid8_r   [SLICE_GROUPS];
  logic                          first8_r   [SLICE_GROUPS];
  logic                          last8_r    [SLICE_GROUPS];
  index_t                        position8_r[SLICE_GROUPS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLICE_LANES; k++) begin
      q_r[k] <= sub_message(i_aligned[k], old_message_r[k]);
      hard_r[k] <= negative(i_aligned[k]);
    end
    for (int g = 0; g < SLICE_GROUPS; g++) begin
      first8_r[g] <= i_min_first;
      last8_r[g] <= i_min_last;
      position8_r[g] <= i_min_position;
      if (!i_rst_n || i_flush) valid8_r[g] <= 1'b0;
      else valid8_r[g] <= i_min_valid;
    end
  end

  // serial minimum search and check parity
  slice_check_t                   acc_r;
  slice_check_t                   acc_nxt;
  logic         [SLICE_LANES-1:0] parity_r;
  logic         [SLICE_LANES-1:0] parity_nxt;

  always_comb begin
    for (int k = 0; k < SLICE_LANES; k++) begin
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
    for (int k = 0; k < SLICE_LANES; k++) begin
      if (valid8_r[k/GROUP_LANES]) begin
        acc_r[k] <= acc_nxt[k];
        parity_r[k] <= parity_nxt[k];
      end
    end
  end

  // new signs and the final check state
  always_ff @(posedge i_clk) begin
    sign_wr_addr_r <= i_write_address;
    for (int k = 0; k < SLICE_LANES; k++) sign_wr_data_r[k] <= negative(q_r[k]);
    check_wr_addr_r <= i_write_row;
    check_wr_data_r <= acc_nxt;
    if (!i_rst_n) begin
      sign_wr_en_r  <= 1'b0;
      check_wr_en_r <= 1'b0;
    end else begin
      sign_wr_en_r  <= i_write_valid;
      check_wr_en_r <= valid8_r[0] && last8_r[0];
    end
  end

  // q fifo entries, in step with the tag fifo of the spine
  slice_entry_t                 fifo_wr_data_r;
  logic                         fifo_wr_en_r;
  logic         [POINTER_W-1:0] fifo_wr_addr_r;
  logic                         fifo_rd_en_r;
  logic         [POINTER_W-1:0] fifo_rd_addr_r;
  slice_entry_t                 pop_entry;

  always_ff @(posedge i_clk) begin
    fifo_wr_addr_r <= i_push_pointer;
    fifo_wr_data_r.q <= q_r;
    fifo_wr_data_r.hard <= hard_r;
    for (int g = 0; g < SLICE_GROUPS; g++) fifo_wr_data_r.position[g] <= position8_r[g];
    fifo_rd_addr_r <= i_pop_pointer;
    if (!i_rst_n || i_flush) begin
      fifo_wr_en_r <= 1'b0;
      fifo_rd_en_r <= 1'b0;
    end else begin
      fifo_wr_en_r <= i_write_valid;
      fifo_rd_en_r <= i_pop;
    end
  end

  ks_ram_1r1w #(
      .WIDTH  ($bits(slice_entry_t)),
      .DEPTH  (Q_DEPTH),
      .OUT_REG(1'b1)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_wr_en  (fifo_wr_en_r),
      .i_wr_addr(fifo_wr_addr_r),
      .i_wr_data(fifo_wr_data_r),
      .i_rd_en  (fifo_rd_en_r),
      .i_rd_addr(fifo_rd_addr_r),
      .o_rd_data(pop_entry)
  );

  // write-phase register, loaded at hand-off
  slice_check_t                   wp_state_r;
  logic         [SLICE_LANES-1:0] wp_parity_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLICE_LANES; k++) begin
      if (valid8_r[k/GROUP_LANES] && last8_r[k/GROUP_LANES]) begin
        wp_state_r[k]  <= acc_nxt[k];
        wp_parity_r[k] <= parity_nxt[k];
      end
    end
    o_parity <= |wp_parity_r;
  end

  // new messages and posteriors in W3
  slice_post_t p_new;

  always_comb begin
    for (int k = 0; k < SLICE_LANES; k++) begin
      p_new[k] = add_message(
        pop_entry.q[k],
        rebuild(
          wp_state_r[k], negative(pop_entry.q[k]), pop_entry.position[k/GROUP_LANES])
      );
    end
  end

  logic [SLICE_LANES-1:0] hard4_r;

  always_ff @(posedge i_clk) begin
    p4_r <= p_new;
    hard4_r <= pop_entry.hard;
  end

  // flipped hard decisions in W4, then the commit data
  always_ff @(posedge i_clk) begin
    logic [SLICE_LANES-1:0] flips;
    for (int k = 0; k < SLICE_LANES; k++) flips[k] = negative(p4_r[k]) != hard4_r[k];
    o_flip <= |flips;
    p5_r   <= p4_r;
    p6_r   <= p5_r;
  end

`ifndef SYNTHESIS
  // the next read of a layer's check state or of an edge's signs comes after its write
  a_check_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_read_valid && i_read_first && check_wr_en_r && i_read_row == check_wr_addr_r));

  a_sign_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_read_valid && sign_wr_en_r && i_read_address == sign_wr_addr_r));

  // the old check state is taken from the RAM output only in the cycle after its read
  a_old_state_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_old_first |-> $past(
      i_read_valid && i_read_first
  ));

  // the stored check state of a layer is the one its write phase forms the new messages from
  a_check_write_at_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_wr_en_r |-> check_wr_data_r == wp_state_r);

  a_lane_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      valid8_r[0] == i_write_valid && direct_r[0] == direct_r[SLICE_GROUPS-1]
      && from_ram_r[0] == from_ram_r[SLICE_GROUPS-1]);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_r[0] && from_ram_r[0]));

  // a decode never reads a buffer while a column of its load is still on the way to the RAM
  for (genvar b = 0; b < 2; b++) begin : g_load_order
    a_no_read_during_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_buffers[b].decode_read |-> !g_buffers[b].load && !$past(
        g_buffers[b].load
    ));
  end

  // A forwarded posterior must equal what the RAM receives when the write commits, whether the
  // commit comes after the forward or before it. A flush in between squashes both. The spine
  // checks the column and the rotation of the same writes.
  forward_e forward2_r;
  logic     forwarded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) forward2_r <= FORWARD_NONE;
    else forward2_r <= i_issue_valid ? i_issue_forward : FORWARD_NONE;
  end

  assign forwarded = forward2_r != FORWARD_NONE;

  a_forward_w2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && $past(
      forwarded && forward2_r == FORWARD_W2 && !i_flush, 2
  ) && !$past(
      i_flush
  ) && !i_flush |-> i_commit_valid && p6_r == $past(
      source, 2
  ));

  a_forward_w3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      forwarded && forward2_r == FORWARD_W3 && !i_flush
  ) && !i_flush |-> i_commit_valid && p6_r == $past(
      source
  ));

  a_forward_w4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      forwarded && forward2_r == FORWARD_W4 |-> i_commit_valid && p6_r == source);

  a_forward_w5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      forwarded && forward2_r == FORWARD_W5 |-> $past(
      i_commit_valid
  ) && $past(
      p6_r
  ) == source);

  a_forward_w6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      forwarded && forward2_r == FORWARD_W6 |-> $past(
      i_commit_valid, 2
  ) && $past(
      p6_r, 2
  ) == source);
`endif

endmodule
