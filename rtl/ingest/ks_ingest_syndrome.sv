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

  localparam int HARD_DEPTH = 4;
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

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_RUN,
    ENGINE_DRAIN,
    ENGINE_COUNT,
    ENGINE_SUM,
    ENGINE_DONE
  } engine_e;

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
  logic                              view_valid;
  logic                              view_pop;
  column_entry_t                     view_head;
  logic          [ VIEW_COUNT_W-1:0] view_count;
  logic                              result_push;
  logic                              result_full;
  logic                              hard_ready_unused;
  logic                              hard_full_unused;
  logic                              hard_empty_unused;
  logic                              view_ready_unused;
  logic                              view_full_unused;
  logic                              view_empty_unused;
  logic                              result_ready_unused;
  logic          [              1:0] result_count_unused;
  logic                              result_empty_unused;

  // prefetch of the column view
  logic                              fetch_active_r;
  code_id_t                          fetch_code_r;
  version_t                          fetch_version_r;
  logic          [         CIRC_W:0] fetch_index_r;
  logic          [         CIRC_W:0] fetch_limit_r;
  logic          [ VIEW_COUNT_W-1:0] inflight_r;
  logic                              fetch;

  // engine
  engine_e                           engine_r;
  engine_e                           engine_nxt;
  logic                              count_mode_r;
  logic                              z256_r;
  logic                              step;
  logic                              pipe_busy;
  logic          [       PAIR_W-1:0] pair_r;
  logic                              clear;

  // rotation
  logic                              r1_valid_r;
  row_t                              r1_row_r;
  logic          [       STEP_W-1:0] r1_fine_r;
  logic                              r1_z256_r;
  logic          [        LANES-1:0] r1_data_r;
  logic          [        LANES-1:0] r1_input;
  logic                              r2_valid_r;
  row_t                              r2_row_r;
  logic          [        LANES-1:0] r2_data_r;
  logic          [        LANES-1:0] r2_rotated;
  logic          [        LANES-1:0] syndrome_r          [MB_MAX];

  // weight count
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

  // column view prefetch, credited against the queue
  assign fetch = fetch_active_r && fetch_index_r < fetch_limit_r &&
      (VIEW_COUNT_W + 1)'(view_count) + (VIEW_COUNT_W + 1)'(inflight_r) <
      (VIEW_COUNT_W + 1)'(VIEW_DEPTH);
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
      .i_push_valid(i_cv_valid && fetch_active_r),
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
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + VIEW_COUNT_W'(fetch) - VIEW_COUNT_W'(i_cv_valid);
    end
  end

  // engine control
  assign pipe_busy = r1_valid_r || r2_valid_r;
  assign step = engine_r == ENGINE_RUN && hard_valid && hard_head.column && view_valid;

  always_comb begin
    engine_nxt = engine_r;
    hard_pop = 1'b0;
    view_pop = 1'b0;
    result_push = 1'b0;
    clear = 1'b0;
    case (engine_r)
      ENGINE_IDLE: begin
        if (hard_valid) begin
          if (hard_head.column && hard_head.first) begin
            engine_nxt = ENGINE_RUN;
          end else begin
            hard_pop   = 1'b1;
            engine_nxt = ENGINE_DRAIN;
          end
        end
      end
      ENGINE_RUN: begin
        if (hard_valid && !hard_head.column) begin
          hard_pop   = 1'b1;
          engine_nxt = ENGINE_DRAIN;
        end else if (step) begin
          view_pop = 1'b1;
          if (view_head.last) begin
            hard_pop = 1'b1;
            if (hard_head.last) engine_nxt = ENGINE_DRAIN;
          end
        end
      end
      ENGINE_DRAIN: begin
        view_pop = view_valid;
        if (!pipe_busy && inflight_r == '0 && !view_valid) begin
          engine_nxt = count_mode_r ? ENGINE_COUNT : ENGINE_DONE;
        end
      end
      ENGINE_COUNT: begin
        if (pair_r == PAIR_W'(PAIRS - 1)) engine_nxt = ENGINE_SUM;
      end
      ENGINE_SUM: begin
        if (!c1_valid_r && !c2_valid_r) engine_nxt = ENGINE_DONE;
      end
      ENGINE_DONE: begin
        if (!result_full) begin
          result_push = 1'b1;
          clear       = 1'b1;
          engine_nxt  = ENGINE_IDLE;
        end
      end
      default: engine_nxt = ENGINE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_r       <= ENGINE_IDLE;
      fetch_active_r <= 1'b0;
      count_mode_r   <= 1'b0;
      pair_r         <= '0;
    end else begin
      engine_r <= engine_nxt;
      if (fetch) fetch_index_r <= fetch_index_r + 1'b1;
      case (engine_r)
        ENGINE_IDLE: begin
          pair_r <= '0;
          if (engine_nxt == ENGINE_RUN) begin
            fetch_active_r  <= 1'b1;
            fetch_index_r   <= '0;
            fetch_limit_r   <= hard_head.circulants;
            fetch_code_r    <= hard_head.code;
            fetch_version_r <= hard_head.version;
            z256_r          <= hard_head.z256;
          end else if (engine_nxt == ENGINE_DRAIN) begin
            count_mode_r <= 1'b0;
          end
        end
        ENGINE_RUN: begin
          if (engine_nxt == ENGINE_DRAIN) begin
            fetch_active_r <= 1'b0;
            count_mode_r   <= hard_head.column;
          end
        end
        ENGINE_COUNT: pair_r <= pair_r + 1'b1;
        default: ;
      endcase
    end
  end

  // rotation by the shift in two registered halves, then the row update
  assign r1_input = z256_r ? hard_head.hard : {hard_head.hard[HALF-1:0], hard_head.hard[HALF-1:0]};
  assign r2_rotated = rotate_right(r1_data_r, r1_fine_r, 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= step;
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      r1_row_r  <= view_head.row;
      r1_fine_r <= view_head.shift[STEP_W-1:0];
      r1_z256_r <= z256_r;
      r1_data_r <= rotate_right(r1_input, view_head.shift[SHIFT_W-1:STEP_W], 1 << STEP_W);
    end
    if (r1_valid_r) begin
      r2_row_r  <= r1_row_r;
      r2_data_r <= r1_z256_r ? r2_rotated : {{HALF{1'b0}}, r2_rotated[HALF-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      for (int r = 0; r < MB_MAX; r++) syndrome_r[r] <= '0;
    end else if (r2_valid_r) begin
      syndrome_r[r2_row_r] <= syndrome_r[r2_row_r] ^ r2_data_r;
    end
  end

  // weight, two rows a cycle
  assign pair_bits = {syndrome_r[2*pair_r+1], syndrome_r[2*pair_r]};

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
      c1_valid_r <= engine_r == ENGINE_COUNT;
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (engine_r == ENGINE_COUNT) chunk_r <= chunk_now;
    if (c1_valid_r) c2_count_r <= pair_sum;
    if (engine_r == ENGINE_DRAIN) weight_r <= '0;
    else if (c2_valid_r) weight_r <= weight_r + SW_W'(c2_count_r);
  end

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
  a_view_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (VIEW_COUNT_W + 1)'(view_count) + (VIEW_COUNT_W + 1)'(inflight_r) <=
      (VIEW_COUNT_W + 1)'(VIEW_DEPTH));
  a_inflight_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cv_valid |-> inflight_r != '0);
  a_packet_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_r == ENGINE_IDLE && hard_valid && hard_head.column |-> hard_head.first);
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_push |-> !result_full);
  a_count_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_r == ENGINE_COUNT |-> !pipe_busy);
`endif

endmodule
