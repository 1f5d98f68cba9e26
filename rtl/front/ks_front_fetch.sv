module ks_front_fetch
  import ks_pkg::*;
  import ks_front_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    input  logic        [63:6] i_base,
    input  ring_size_t         i_size,
    input  ring_index_t        i_tail,
    input  logic               i_ring_reset,
    input  logic               i_resume,
    output ring_index_t        o_head,
    output logic               o_halted,
    output logic               o_error,
    output ring_index_t        o_error_index,
    output logic               o_busy,
    output logic               o_rd_addr_valid,
    input  logic               i_rd_addr_ready,
    output axi_addr_t          o_rd_addr,
    input  logic               i_rd_data_valid,
    output logic               o_rd_data_ready,
    input  axi_rdata_t         i_rd_data,
    output logic               o_desc_valid,
    input  logic               i_desc_ready,
    output descriptor_t        o_desc
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int LOW_W = 32 - 6;
  localparam logic [7:0] DESCRIPTOR_BEATS = 8'd2;

  ring_index_t               mask;
  ring_index_t               fetch_r;
  ring_index_t               head_r;
  ring_index_t               error_index_r;
  logic                      halted_r;
  logic                      drop_r;
  logic        [COUNT_W-1:0] outstanding_r;
  logic        [COUNT_W-1:0] outstanding_nxt;
  logic        [COUNT_W-1:0] credits_r;
  logic        [COUNT_W-1:0] credits_nxt;
  logic                      ar_valid_r;
  axi_addr_t                 ar_r;
  logic        [       31:0] base_high_next_r;
  logic        [    LOW_W:0] low_sum;
  addr_t                     fetch_addr;
  logic                      issue;
  logic                      beat_first;
  logic                      beat_last;
  logic                      beat_error;
  logic                      first_error_r;
  descriptor_t               first_r;
  logic                      complete;
  logic                      failed;
  logic                      push;
  logic                      push_ready;
  logic                      pop;
  logic        [COUNT_W-1:0] queued;
  logic                      queue_full_unused;
  logic                      queue_empty_unused;

  assign mask = ring_mask(i_size);

  // descriptor address, with the carry into the upper word taken from a precomputed increment
  assign low_sum = {1'b0, i_base[31:6]} + (LOW_W + 1)'(fetch_r);
  assign fetch_addr = {low_sum[LOW_W] ? base_high_next_r : i_base[63:32], low_sum[LOW_W-1:0], 6'b0};

  assign issue = i_enable && !halted_r && !drop_r && !i_ring_reset && fetch_r != (i_tail & mask)
      && credits_r != '0 && (!ar_valid_r || i_rd_addr_ready);

  assign o_rd_addr_valid = ar_valid_r && i_rst_n;
  assign o_rd_addr = ar_r;
  assign o_rd_data_ready = i_rst_n;

  // Two beats a descriptor, and only the first one carries fields. A burst ends with rlast, so a
  // dropped burst is counted off at its last beat.
  assign beat_last = i_rd_data_valid && i_rd_data.last;
  assign beat_first = i_rd_data_valid && !i_rd_data.last;
  assign beat_error = i_rd_data.resp inside {2'b10, 2'b11};
  assign complete = beat_last && !drop_r && !i_ring_reset;
  assign failed = complete && (beat_error || first_error_r);
  assign push = complete && !failed && !halted_r;
  assign pop = o_desc_valid && i_desc_ready;

  always_comb begin
    outstanding_nxt = outstanding_r + COUNT_W'(issue) - COUNT_W'(beat_last);
    credits_nxt = credits_r - COUNT_W'(issue) + COUNT_W'(pop) + COUNT_W'(beat_last && !push);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r       <= '0;
      head_r        <= '0;
      error_index_r <= '0;
      halted_r      <= 1'b0;
      drop_r        <= 1'b0;
      outstanding_r <= '0;
      credits_r     <= COUNT_W'(DEPTH);
      ar_valid_r    <= 1'b0;
      first_error_r <= 1'b0;
    end else begin
      outstanding_r <= outstanding_nxt;
      credits_r     <= credits_nxt;
      if (issue) ar_valid_r <= 1'b1;
      else if (i_rd_addr_ready) ar_valid_r <= 1'b0;
      if (beat_first) first_error_r <= beat_error;

      if (i_ring_reset) begin
        fetch_r <= '0;
        head_r  <= '0;
        drop_r  <= outstanding_nxt != '0;
      end else begin
        if (issue) fetch_r <= (fetch_r + 1'b1) & mask;
        if (push) head_r <= (head_r + 1'b1) & mask;
        if (drop_r && outstanding_nxt == '0) drop_r <= 1'b0;

        // a failed read halts the fetch, and reads already issued behind it are dropped
        if (failed && !halted_r) begin
          halted_r      <= 1'b1;
          error_index_r <= head_r;
          fetch_r       <= head_r;
          drop_r        <= outstanding_nxt != '0;
        end else if (i_resume && halted_r) begin
          halted_r <= 1'b0;
          fetch_r  <= head_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_high_next_r <= '0;
    else base_high_next_r <= i_base[63:32] + 1'b1;
  end

  // the reserved bytes 0x06, 0x0E and 0x16 of the first beat are ignored
  descriptor_t parsed;
  logic [47:0] reserved_unused;

  assign parsed = '{
          tag: i_rd_data.data[15:0],
          code: i_rd_data.data[23:16],
          recipe: i_rd_data.data[31:24],
          passes: i_rd_data.data[39:32],
          iterations: i_rd_data.data[47:40],
          locator_a: beat_locator(i_rd_data.data[111:64]),
          locator_b: beat_locator(i_rd_data.data[175:128]),
          dest: i_rd_data.data[255:192]
      };
  assign reserved_unused = {
    i_rd_data.data[191:176], i_rd_data.data[127:112], i_rd_data.data[63:48]
  };

  always_ff @(posedge i_clk) begin
    if (issue) ar_r <= '{addr: fetch_addr, len: DESCRIPTOR_BEATS - 1'b1};
    if (beat_first) first_r <= parsed;
  end

  ks_fifo #(
      .WIDTH  ($bits(descriptor_t)),
      .DEPTH  (DEPTH),
      .USE_RAM(1'b0)
  ) descriptors (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data (first_r),
      .o_pop_valid (o_desc_valid),
      .i_pop_ready (i_desc_ready),
      .o_pop_data  (o_desc),
      .o_count     (queued),
      .o_full      (queue_full_unused),
      .o_empty     (queue_empty_unused)
  );

  assign o_head = head_r;
  assign o_halted = halted_r;
  assign o_error = failed && !halted_r;
  assign o_error_index = error_index_r;
  assign o_busy = outstanding_r != '0 || queued != '0 || ar_valid_r;

`ifndef SYNTHESIS
  a_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(credits_r) + int'(outstanding_r) + int'(queued) == DEPTH);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready);
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid |-> outstanding_r != '0);
  a_address_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_addr_valid && !i_rd_addr_ready |=> o_rd_addr_valid && $stable(
      o_rd_addr
  ));
  a_high_increment_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> base_high_next_r == i_base[63:32] + 1'b1);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rd_addr_valid && !o_desc_valid);
`endif

endmodule
