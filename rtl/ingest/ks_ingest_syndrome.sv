module ks_ingest_syndrome
  import ks_pkg::*;
  import ks_ingest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // hard planes and packet ends from the port
    input  logic        i_push_valid,
    input  hard_entry_t i_push,
    output logic        o_almost_full,

    // column view
    output logic                       o_cv_en,
    output code_id_t                   o_cv_code,
    output version_t                   o_cv_version,
    output logic          [CIRC_W-1:0] o_cv_index,
    input  logic                       i_cv_valid,
    input  column_entry_t              i_cv_entry,

    // one result a packet, zero for a packet that ended without a full codeword
    output logic     o_result_valid,
    input  logic     i_result_ready,
    output sweight_t o_result
);

  localparam int HARD_DEPTH = 6;
  localparam int VIEW_DEPTH = 4;
  localparam int VIEW_COUNT_W = $clog2(VIEW_DEPTH + 1);
  localparam int HARD_COUNT_W = $clog2(HARD_DEPTH + 1);
  localparam int PAIRS = MB_MAX / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int CHUNK = 32;
  localparam int CHUNKS = 2 * LANES / CHUNK;
  localparam int CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int PAIR_COUNT_W = $clog2(2 * LANES + 1);
  localparam int HALF = LANES / 2;
  localparam int STEP_W = SHIFT_W / 2;
  localparam int PACKET_SEQ_W = 4;

  typedef struct packed {
    code_id_t        code;
    version_t        version;
    logic [CIRC_W:0] circulants;
  } packet_info_t;

  // rotate right in four constant steps of unit << b
  function automatic logic [LANES-1:0] rotate_right(
      input logic [LANES-1:0] value, input logic [STEP_W-1:0] amount, input int unsigned unit);
    logic [LANES-1:0] x;
    x = value;
    for (int b = 0; b < STEP_W; b++) begin
      if (amount[b]) x = (x >> (unit << b)) | (x << (LANES - (unit << b)));
    end
    return x;
  endfunction

  // queues
  logic                              hard_valid;
  logic                              hard_pop;
  hard_entry_t                       hard_head;
  logic          [ HARD_COUNT_W-1:0] hard_count;
  logic                              info_push;
  packet_info_t                      info_in;
  logic                              info_valid;
  logic                              info_take;
  packet_info_t                      info_head;
  logic          [ HARD_COUNT_W-1:0] info_count;
  logic                              info_full_unused;
  logic                              view_valid;
  logic                              view_pop;
  column_entry_t                     view_head;
  logic          [ VIEW_COUNT_W-1:0] view_count;
  logic                              result_push;
  logic                              result_full;
  logic                              hard_ready_unused;
  logic                              hard_binding_unused;
  logic                              hard_full_unused;
  logic                              hard_empty_unused;
  logic                              info_ready_unused;
  logic                              info_empty_unused;
  logic                              view_ready_unused;
  logic                              view_full_unused;
  logic                              view_empty_unused;
  logic                              result_ready_unused;
  logic          [              1:0] result_count_unused;
  logic                              result_empty_unused;

  // prefetch of the column view, one packet after another
  logic                              fetch_active_r;
  code_id_t                          fetch_code_r;
  version_t                          fetch_version_r;
  logic          [         CIRC_W:0] fetch_index_r;
  logic          [         CIRC_W:0] fetch_limit_r;
  logic          [ PACKET_SEQ_W-1:0] fetch_seq_r;
  logic          [ VIEW_COUNT_W-1:0] inflight_r;
  logic                              fetch_more;
  logic                              fetch;
  logic                              fetch_stop;

  // engine
  logic          [ PACKET_SEQ_W-1:0] engine_seq_r;
  logic                              in_packet_r;
  logic                              discard_r;
  logic                              discard_end_r;
  logic          [         CIRC_W:0] limit_r;
  logic          [         CIRC_W:0] consumed_r;
  logic                              fetch_on_packet;
  logic                              end_free;
  logic                              packet_last;
  logic          [         CIRC_W:0] limit_now;
  logic          [         CIRC_W:0] consumed_now;
  logic                              early_end;
  logic                              packet_end;
  logic                              step;
  logic                              drop_entry;
  logic                              token;
  logic                              end_marker;
  logic                              end_mode;
  logic                              packet_done;
  logic                              discard_start;

  // rotation
  logic                              r1_valid_r;
  logic                              r1_end_r;
  logic                              r1_mode_r;
  row_t                              r1_row_r;
  logic          [       STEP_W-1:0] r1_fine_r;
  logic                              r1_z256_r;
  logic          [        LANES-1:0] r1_data_r;
  logic          [        LANES-1:0] r1_input;
  logic                              r2_valid_r;
  logic                              r2_end_r;
  logic                              r2_mode_r;
  row_t                              r2_row_r;
  logic          [        LANES-1:0] r2_data_r;
  logic          [        LANES-1:0] r2_rotated;
  logic          [        LANES-1:0] syndrome_r          [MB_MAX];
  logic          [        LANES-1:0] syndrome_nxt        [MB_MAX];

  // weight count of the rows of the last packet
  logic          [        LANES-1:0] count_rows_r        [MB_MAX];
  logic                              count_busy_r;
  logic                              counting_r;
  logic                              count_mode_r;
  logic          [       PAIR_W-1:0] pair_r;
  logic                              c1_valid_r;
  logic          [CHUNK_COUNT_W-1:0] chunk_now           [CHUNKS];
  logic          [CHUNK_COUNT_W-1:0] chunk_r             [CHUNKS];
  logic          [      2*LANES-1:0] pair_bits;
  logic                              c2_valid_r;
  logic          [ PAIR_COUNT_W-1:0] c2_count_r;
  logic          [ PAIR_COUNT_W-1:0] pair_sum;
  sweight_t                          weight_r;

  ks_fifo #(
      .WIDTH($bits(hard_entry_t)),
      .DEPTH(HARD_DEPTH)
  ) hard_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(hard_ready_unused),
      .i_push_data (i_push),
      .o_pop_valid (hard_valid),
      .i_pop_ready (hard_pop),
      .o_pop_data  (hard_head),
      .o_count     (hard_count),
      .o_full      (hard_full_unused),
      .o_empty     (hard_empty_unused)
  );

  assign o_almost_full = hard_count >= HARD_COUNT_W'(HARD_DEPTH - 1);

  // the prefetcher takes the code binding from the packet's own queue
  assign hard_binding_unused = ^{hard_head.code, hard_head.version};

  // code binding of each packet, taken by the prefetcher as soon as the one before is fetched
  assign info_push = i_push_valid && i_push.column && i_push.first;
  assign info_in = '{code: i_push.code, version: i_push.version, circulants: i_push.circulants};

  ks_fifo #(
      .WIDTH($bits(packet_info_t)),
      .DEPTH(HARD_DEPTH)
  ) info_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(info_push),
      .o_push_ready(info_ready_unused),
      .i_push_data (info_in),
      .o_pop_valid (info_valid),
      .i_pop_ready (info_take),
      .o_pop_data  (info_head),
      .o_count     (info_count),
      .o_full      (info_full_unused),
      .o_empty     (info_empty_unused)
  );

  // column view prefetch, credited against the queue
  assign fetch_more = fetch_active_r && fetch_index_r < fetch_limit_r;
  assign fetch = fetch_more &&
      (VIEW_COUNT_W + 1)'(view_count) + (VIEW_COUNT_W + 1)'(inflight_r) <
      (VIEW_COUNT_W + 1)'(VIEW_DEPTH);
  assign info_take = info_valid && !fetch_more;
  assign o_cv_en = fetch;
  assign o_cv_code = fetch_code_r;
  assign o_cv_version = fetch_version_r;
  assign o_cv_index = fetch_index_r[CIRC_W-1:0];

  ks_fifo #(
      .WIDTH($bits(column_entry_t)),
      .DEPTH(VIEW_DEPTH)
  ) view_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_cv_valid),
      .o_push_ready(view_ready_unused),
      .i_push_data (i_cv_entry),
      .o_pop_valid (view_valid),
      .i_pop_ready (view_pop),
      .o_pop_data  (view_head),
      .o_count     (view_count),
      .o_full      (view_full_unused),
      .o_empty     (view_empty_unused)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r     <= '0;
      fetch_active_r <= 1'b0;
      fetch_seq_r    <= '0;
    end else begin
      inflight_r <= inflight_r + VIEW_COUNT_W'(fetch) - VIEW_COUNT_W'(i_cv_valid);
      if (info_take) begin
        fetch_active_r <= 1'b1;
        fetch_seq_r    <= fetch_seq_r + 1'b1;
      end
    end
  end

  // A packet that ends early stops the prefetch of its own entries where it stands.
  always_ff @(posedge i_clk) begin
    if (info_take) begin
      fetch_code_r    <= info_head.code;
      fetch_version_r <= info_head.version;
      fetch_index_r   <= '0;
      fetch_limit_r   <= info_head.circulants;
    end else begin
      if (fetch) fetch_index_r <= fetch_index_r + 1'b1;
      if (fetch_stop) fetch_limit_r <= fetch_index_r + (CIRC_W + 1)'(fetch);
    end
  end

  // engine control
  assign fetch_on_packet = fetch_seq_r == engine_seq_r + 1'b1;
  assign end_free = !count_busy_r && !r1_end_r && !r2_end_r;
  // A packet that ends on a column before the last one (TLAST early) is counted over the
  // columns it delivered, and the rest of its prefetched entries are dropped after its count.
  assign packet_last = view_head.last && hard_head.last;
  assign limit_now = in_packet_r ? limit_r : hard_head.circulants;
  assign consumed_now = (in_packet_r ? consumed_r : '0) + 1'b1;
  assign step = hard_valid && hard_head.column && !discard_r && view_valid &&
      (!packet_last || end_free);
  assign early_end = step && packet_last && consumed_now != limit_now;
  assign packet_end = step && packet_last && !early_end;
  assign token = hard_valid && !hard_head.column && !discard_r;
  assign discard_start = token && in_packet_r;
  assign fetch_stop = (discard_start || early_end) && fetch_on_packet && fetch_more;
  assign drop_entry = discard_r && view_valid && consumed_r < limit_r;
  assign packet_done = discard_r && consumed_r == limit_r && (discard_end_r || end_free);
  assign end_marker = (step && packet_last) || (token && !in_packet_r && end_free) ||
      (packet_done && !discard_end_r);
  assign end_mode = step;
  assign view_pop = step || drop_entry;
  assign hard_pop = (step && view_head.last) || (token && !in_packet_r && end_free) ||
      (packet_done && !discard_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_seq_r  <= '0;
      in_packet_r   <= 1'b0;
      discard_r     <= 1'b0;
      discard_end_r <= 1'b0;
      consumed_r    <= '0;
    end else begin
      if (step) begin
        in_packet_r <= !packet_end;
        consumed_r  <= packet_end ? '0 : consumed_now;
        if (packet_end) engine_seq_r <= engine_seq_r + 1'b1;
      end
      if (discard_start || early_end) discard_r <= 1'b1;
      if (early_end) discard_end_r <= 1'b1;
      if (drop_entry) consumed_r <= consumed_r + 1'b1;
      if (packet_done) begin
        discard_r     <= 1'b0;
        discard_end_r <= 1'b0;
        in_packet_r   <= 1'b0;
        consumed_r    <= '0;
        engine_seq_r  <= engine_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_stop) limit_r <= fetch_index_r + (CIRC_W + 1)'(fetch);
    else if (step && !in_packet_r) limit_r <= hard_head.circulants;
  end

  // rotation by the shift in two registered halves, then the row update
  assign r1_input = hard_head.z256 ? hard_head.hard :
      {hard_head.hard[HALF-1:0], hard_head.hard[HALF-1:0]};
  assign r2_rotated = rotate_right(r1_data_r, r1_fine_r, 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r1_end_r   <= 1'b0;
      r2_valid_r <= 1'b0;
      r2_end_r   <= 1'b0;
    end else begin
      r1_valid_r <= step;
      r1_end_r   <= end_marker;
      r2_valid_r <= r1_valid_r;
      r2_end_r   <= r1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_mode_r <= end_mode;
    r2_mode_r <= r1_mode_r;
    if (step) begin
      r1_row_r  <= view_head.row;
      r1_fine_r <= view_head.shift[STEP_W-1:0];
      r1_z256_r <= hard_head.z256;
      r1_data_r <= rotate_right(r1_input, view_head.shift[SHIFT_W-1:STEP_W], 1 << STEP_W);
    end
    if (r1_valid_r) begin
      r2_row_r  <= r1_row_r;
      r2_data_r <= r1_z256_r ? r2_rotated : {{HALF{1'b0}}, r2_rotated[HALF-1:0]};
    end
  end

  // The last write of a packet goes into the count rows, and the rows clear for the next packet
  // in the same cycle, so the next packet's first write can follow at once.
  always_comb begin
    for (int r = 0; r < MB_MAX; r++) syndrome_nxt[r] = syndrome_r[r];
    if (r2_valid_r) syndrome_nxt[r2_row_r] = syndrome_r[r2_row_r] ^ r2_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || r2_end_r) begin
      for (int r = 0; r < MB_MAX; r++) syndrome_r[r] <= '0;
    end else if (r2_valid_r) begin
      syndrome_r <= syndrome_nxt;
    end
  end

  // The count rows shift down by two rows a cycle, so the popcounts always read rows 0 and 1.
  always_ff @(posedge i_clk) begin
    if (r2_end_r && r2_mode_r) begin
      count_rows_r <= syndrome_nxt;
    end else if (counting_r) begin
      for (int r = 0; r < MB_MAX - 2; r++) count_rows_r[r] <= count_rows_r[r+2];
      count_rows_r[MB_MAX-2] <= '0;
      count_rows_r[MB_MAX-1] <= '0;
    end
  end

  // weight, two rows a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_busy_r <= 1'b0;
      counting_r   <= 1'b0;
      pair_r       <= '0;
    end else begin
      if (r2_end_r) begin
        count_busy_r <= 1'b1;
        counting_r   <= r2_mode_r;
        pair_r       <= '0;
      end else begin
        if (counting_r) begin
          pair_r <= pair_r + 1'b1;
          if (pair_r == PAIR_W'(PAIRS - 1)) counting_r <= 1'b0;
        end
        if (result_push) count_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r2_end_r) count_mode_r <= r2_mode_r;
  end

  assign pair_bits = {count_rows_r[1], count_rows_r[0]};

  for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk
    ks_popcount #(
        .WIDTH(CHUNK)
    ) ones (
        .i_bits (pair_bits[k*CHUNK+:CHUNK]),
        .o_count(chunk_now[k])
    );
  end

  always_comb begin
    pair_sum = '0;
    for (int k = 0; k < CHUNKS; k++) pair_sum = pair_sum + PAIR_COUNT_W'(chunk_r[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= counting_r;
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (counting_r) chunk_r <= chunk_now;
    if (c1_valid_r) c2_count_r <= pair_sum;
    if (r2_end_r) weight_r <= '0;
    else if (c2_valid_r) weight_r <= weight_r + SW_W'(c2_count_r);
  end

  assign result_push = count_busy_r && !r2_end_r && !counting_r && !c1_valid_r && !c2_valid_r &&
      !result_full;

  ks_fifo #(
      .WIDTH(SW_W),
      .DEPTH(2)
  ) result_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(result_push),
      .o_push_ready(result_ready_unused),
      .i_push_data (count_mode_r ? weight_r : '0),
      .o_pop_valid (o_result_valid),
      .i_pop_ready (i_result_ready),
      .o_pop_data  (o_result),
      .o_count     (result_count_unused),
      .o_full      (result_full),
      .o_empty     (result_empty_unused)
  );

`ifndef SYNTHESIS
  a_hard_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid |-> hard_count < HARD_COUNT_W'(HARD_DEPTH));
  a_info_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      info_push |-> info_count < HARD_COUNT_W'(HARD_DEPTH));
  a_view_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (VIEW_COUNT_W + 1)'(view_count) + (VIEW_COUNT_W + 1)'(inflight_r) <=
      (VIEW_COUNT_W + 1)'(VIEW_DEPTH));
  a_inflight_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cv_valid |-> inflight_r != '0);
  a_packet_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hard_valid && hard_head.column && !in_packet_r |-> hard_head.first);
  a_step_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && !in_packet_r |-> fetch_seq_r != engine_seq_r);
  a_packet_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_packet_r |-> consumed_r <= limit_r);
  a_drop_own_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_r |-> in_packet_r);
  a_one_end_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_marker |-> !r1_end_r && !r2_end_r && !count_busy_r);
  a_stop_within_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_stop |-> fetch_index_r >= (early_end ? consumed_now : consumed_r));
  a_end_after_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r2_end_r |-> !count_busy_r);
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_push |-> !result_full);
`endif

endmodule
