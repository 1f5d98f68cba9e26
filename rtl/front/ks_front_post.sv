module ks_front_post
  import ks_pkg::*;
  import ks_front_pkg::*;
#(
    parameter int NUM_TAGS    = 128,
    parameter int OUTSTANDING = 4
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_cpl_valid,
    output logic               o_cpl_ready,
    input  completion_t        i_cpl,
    input  logic               i_reject_valid,
    output logic               o_reject_ready,
    input  record_t            i_reject,
    output logic               o_release_valid,
    output tag_t               o_release_tag,
    input  code_id_t           i_release_code,
    input  version_t           i_release_version,
    output logic               o_code_release_valid,
    output code_id_t           o_code_release_code,
    output version_t           o_code_release_version,
    input  logic               i_enable,
    input  logic        [63:5] i_base,
    input  ring_size_t         i_size,
    input  ring_index_t        i_head,
    input  logic               i_ring_reset,
    input  logic               i_resume,
    output ring_index_t        o_tail,
    output logic               o_phase,
    output logic               o_halted,
    output logic               o_written,
    output logic               o_error,
    output logic               o_busy,
    output logic               o_wr_addr_valid,
    input  logic               i_wr_addr_ready,
    output axi_addr_t          o_wr_addr,
    output logic               o_wr_data_valid,
    input  logic               i_wr_data_ready,
    output axi_wdata_t         o_wr_data,
    input  logic               i_wr_resp_valid,
    output logic               o_wr_resp_ready,
    input  logic        [ 1:0] i_wr_resp
);

  localparam int QUEUE_COUNT_W = $clog2(NUM_TAGS + 1);
  localparam int HELD_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int LOW_W = 32 - 5;

  // completion queue, one entry for every tag
  logic                            queue_valid;
  logic                            queue_pop;
  logic                            queue_full;
  logic                            queue_push_ready_unused;
  logic                            queue_empty;
  completion_t                     queue_head;
  logic        [QUEUE_COUNT_W-1:0] queue_count;

  assign o_cpl_ready = i_rst_n;

  ks_fifo #(
      .WIDTH($bits(completion_t)),
      .DEPTH(NUM_TAGS)
  ) queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_cpl_valid),
      .o_push_ready(queue_push_ready_unused),
      .i_push_data (i_cpl),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_head),
      .o_count     (queue_count),
      .o_full      (queue_full),
      .o_empty     (queue_empty)
  );

  // The single rejection slot counts the queue entries that finished before it, so entries leave
  // in the order they finished.
  logic                        reject_valid_r;
  record_t                     reject_r;
  logic    [QUEUE_COUNT_W-1:0] ahead_r;
  logic                        take_reject;
  logic                        take_queue;

  assign o_reject_ready = !reject_valid_r && i_rst_n;
  assign take_reject = reject_valid_r && ahead_r == '0;
  assign take_queue = !take_reject && queue_valid;

  // sent entries wait for their response, failed ones for a retry
  logic                           sent_valid;
  logic                           sent_full;
  logic                           sent_pop;
  posted_t                        sent_head;
  logic                           sent_push_ready_unused;
  logic                           sent_empty;
  logic                           write_failed;
  logic        [HELD_COUNT_W-1:0] sent_count;
  logic                           retry_valid;
  logic                           retry_pop;
  logic                           retry_push;
  posted_t                        retry_head;
  logic                           retry_push_ready_unused;
  logic                           retry_full_unused;
  logic                           retry_empty;
  logic        [HELD_COUNT_W-1:0] retry_count;

  // Entries issued before the last ring move lead both queues. A failed one is written again as
  // the next entry of the new ring, because its old index and phase belong to the old ring.
  logic        [HELD_COUNT_W-1:0] moved_sent_r;
  logic        [HELD_COUNT_W-1:0] moved_sent_nxt;
  logic        [HELD_COUNT_W-1:0] moved_retries_r;
  logic        [HELD_COUNT_W-1:0] moved_retries_nxt;
  logic                           relocate;

  // posting
  ring_index_t                    mask;
  ring_index_t                    tail_r;
  ring_index_t                    tail_next;
  logic                           phase_r;
  logic                           halted_r;
  logic                           room;
  logic                           out_ready;
  logic                           aw_ready;
  logic                           w_ready;
  logic                           post;
  logic                           retry;
  logic                           issue;
  logic                           advance;
  record_t                        queue_entry;
  posted_t                        issued;
  logic        [            63:5] post_addr_r;
  logic        [            63:5] retry_addr_r;
  logic                           retry_wait_r;
  logic        [            31:0] base_high_next_r;
  axi_addr_t                      aw_in;
  axi_wdata_t                     w_in;

  assign mask = ring_mask(i_size);
  assign tail_next = (tail_r + 1'b1) & mask;
  assign room = tail_next != (i_head & mask);
  assign out_ready = aw_ready && w_ready && !sent_full;

  assign relocate = moved_retries_r != '0;
  assign retry = retry_valid && !retry_wait_r && i_enable && !halted_r && out_ready
      && (!relocate || (room && !i_ring_reset));
  assign post = (take_reject || take_queue) && i_enable && !halted_r && !i_ring_reset && room
      && retry_empty && out_ready;
  assign issue = post || retry;
  assign advance = post || (retry && relocate);
  assign retry_pop = retry;
  assign queue_pop = post && take_queue;

  assign queue_entry = '{
          tag: 16'(queue_head.tag),
          status: queue_head.status,
          cause: CAUSE_NONE,
          passes: queue_head.passes,
          iterations: queue_head.iterations,
          excluded: queue_head.excluded,
          sweight_a: queue_head.sweight_a,
          sweight_b: queue_head.sweight_b,
          flags: queue_head.flags,
          zcount_a: queue_head.zcount_a,
          zcount_b: queue_head.zcount_b
      };

  always_comb begin
    if (retry_empty)
      issued = '{entry: take_reject ? reject_r : queue_entry, index: tail_r, phase: phase_r};
    else if (relocate) issued = '{entry: retry_head.entry, index: tail_r, phase: phase_r};
    else issued = retry_head;
  end

  // Both addresses are summed a cycle ahead, so the issue only picks a register. A retry waits a
  // cycle after the one before it, until the address of the new head has been summed.
  assign aw_in = '{addr: {retry_empty || relocate ? post_addr_r : retry_addr_r, 5'b0}, len: 8'd0};
  assign w_in  = '{data: entry_beat(issued.entry, issued.phase), strb: '1, last: 1'b1};

  ks_skid #(
      .WIDTH($bits(axi_addr_t))
  ) aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(aw_ready),
      .i_data (aw_in),
      .o_valid(o_wr_addr_valid),
      .i_ready(i_wr_addr_ready),
      .o_data (o_wr_addr)
  );

  ks_skid #(
      .WIDTH($bits(axi_wdata_t))
  ) w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(w_ready),
      .i_data (w_in),
      .o_valid(o_wr_data_valid),
      .i_ready(i_wr_data_ready),
      .o_data (o_wr_data)
  );

  ks_fifo #(
      .WIDTH  ($bits(posted_t)),
      .DEPTH  (OUTSTANDING),
      .USE_RAM(1'b0)
  ) sent (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(sent_push_ready_unused),
      .i_push_data (issued),
      .o_pop_valid (sent_valid),
      .i_pop_ready (sent_pop),
      .o_pop_data  (sent_head),
      .o_count     (sent_count),
      .o_full      (sent_full),
      .o_empty     (sent_empty)
  );

  // responses come back in issue order, since every completion write has one id
  assign o_wr_resp_ready = i_rst_n;
  assign sent_pop = i_wr_resp_valid && o_wr_resp_ready;
  assign write_failed = i_wr_resp inside {2'b10, 2'b11};
  assign retry_push = sent_pop && write_failed;

  ks_fifo #(
      .WIDTH  ($bits(posted_t)),
      .DEPTH  (OUTSTANDING),
      .USE_RAM(1'b0)
  ) retries (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(retry_push),
      .o_push_ready(retry_push_ready_unused),
      .i_push_data (sent_head),
      .o_pop_valid (retry_valid),
      .i_pop_ready (retry_pop),
      .o_pop_data  (retry_head),
      .o_count     (retry_count),
      .o_full      (retry_full_unused),
      .o_empty     (retry_empty)
  );

  assign o_written = sent_pop && !write_failed;
  assign o_error   = retry_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r         <= '0;
      phase_r        <= 1'b1;
      halted_r       <= 1'b0;
      reject_valid_r <= 1'b0;
      ahead_r        <= '0;
    end else begin
      if (i_ring_reset) begin
        tail_r  <= '0;
        phase_r <= 1'b1;
      end else if (advance) begin
        tail_r <= tail_next;
        if (tail_next == '0) phase_r <= !phase_r;
      end

      if (retry_push) halted_r <= 1'b1;
      else if (i_resume) halted_r <= 1'b0;

      if (i_reject_valid && o_reject_ready) begin
        reject_valid_r <= 1'b1;
        ahead_r <= queue_count + QUEUE_COUNT_W'(i_cpl_valid) - QUEUE_COUNT_W'(queue_pop);
      end else begin
        if (post && take_reject) reject_valid_r <= 1'b0;
        if (queue_pop && reject_valid_r) ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_reject_valid && o_reject_ready) reject_r <= i_reject;
  end

  // a ring move marks every held entry
  always_comb begin
    if (i_ring_reset) begin
      moved_sent_nxt = sent_count + HELD_COUNT_W'(issue) - HELD_COUNT_W'(sent_pop);
      moved_retries_nxt = retry_count + HELD_COUNT_W'(retry_push) - HELD_COUNT_W'(retry_pop);
    end else begin
      moved_sent_nxt = moved_sent_r - HELD_COUNT_W'(sent_pop && moved_sent_r != '0);
      moved_retries_nxt = moved_retries_r + HELD_COUNT_W'(retry_push && moved_sent_r != '0)
          - HELD_COUNT_W'(retry_pop && relocate);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_sent_r    <= '0;
      moved_retries_r <= '0;
    end else begin
      moved_sent_r    <= moved_sent_nxt;
      moved_retries_r <= moved_retries_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_high_next_r <= '0;
    else base_high_next_r <= i_base[63:32] + 1'b1;
  end

  // tag and code version are released as the write is issued
  logic     code_release_valid_r;
  code_id_t code_release_code_r;
  version_t code_release_version_r;

  assign o_release_valid = queue_pop;
  assign o_release_tag   = queue_head.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) code_release_valid_r <= 1'b0;
    else code_release_valid_r <= queue_pop;
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      code_release_code_r    <= i_release_code;
      code_release_version_r <= i_release_version;
    end
  end

  assign o_code_release_valid = code_release_valid_r && i_rst_n;
  assign o_code_release_code = code_release_code_r;
  assign o_code_release_version = code_release_version_r;

  // ring addresses
  function automatic logic [63:5] ring_address(input ring_index_t index);
    logic [LOW_W:0] sum;
    sum = {1'b0, i_base[31:5]} + (LOW_W + 1)'(index);
    return {sum[LOW_W] ? base_high_next_r : i_base[63:32], sum[LOW_W-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retry_wait_r <= 1'b0;
    else retry_wait_r <= retry_pop;
  end

  // The addresses are a cycle old when used. Base and size change only while the ring is
  // disabled, some cycles before it can post again.
  always_ff @(posedge i_clk) begin
    post_addr_r  <= advance ? ring_address(tail_next) : ring_address(tail_r);
    retry_addr_r <= ring_address(retry_head.index);
  end

  assign o_tail = tail_r;
  assign o_phase = phase_r;
  assign o_halted = halted_r;
  assign o_busy = !queue_empty || reject_valid_r || o_wr_addr_valid || o_wr_data_valid
      || !sent_empty || !retry_empty;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> !queue_full);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> sent_valid);
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(sent_count) + int'(retry_count) <= OUTSTANDING);
  a_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reject_valid_r |-> ahead_r <= queue_count);
  a_post_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance |-> {post_addr_r, 5'b0} == {i_base[63:5], 5'b0} + 64'({tail_r, 5'b0}));
  a_retry_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retry && !relocate |-> {retry_addr_r, 5'b0} == {i_base[63:5], 5'b0}
      + 64'({retry_head.index, 5'b0}));
  a_retry_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retry && !relocate |-> (retry_head.index & ~mask) == '0);
  a_moved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      moved_sent_r <= sent_count && moved_retries_r <= retry_count);
  a_reject_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reject_valid |-> o_reject_ready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_cpl_ready && !o_reject_ready && !o_wr_addr_valid && !o_wr_data_valid
      && !o_wr_resp_ready && !o_code_release_valid);
`endif

endmodule
