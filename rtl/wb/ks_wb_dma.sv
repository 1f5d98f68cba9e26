module ks_wb_dma
  import ks_pkg::*;
  import ks_wb_pkg::*;
#(
    parameter  int BEAT_DEPTH     = 16,
    parameter  int BURST_DEPTH    = 4,
    parameter  int RESPONSE_DEPTH = 16,
    localparam int BEAT_FILL_W    = $clog2(BEAT_DEPTH + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_task_valid,
    input  addr_t                         i_task_dest,
    input  logic       [BEAT_COUNT_W-1:0] i_task_beats,
    input  logic                          i_task_partial,
    output logic                          o_busy,
    input  logic                          i_beat_valid,
    input  logic       [      BEAT_W-1:0] i_beat,
    output logic       [ BEAT_FILL_W-1:0] o_beat_count,
    output logic                          o_wr_addr_valid,
    input  logic                          i_wr_addr_ready,
    output axi_addr_t                     o_wr_addr,
    output logic                          o_wr_data_valid,
    input  logic                          i_wr_data_ready,
    output axi_wdata_t                    o_wr_data,
    input  logic                          i_wr_resp_valid,
    output logic                          o_wr_resp_ready,
    input  logic       [             1:0] i_wr_resp,
    output logic                          o_job_done_valid,
    output logic                          o_job_done_error
);

  localparam int PAGE_W = 12;
  localparam int BEAT_SHIFT = $clog2(STRB_W);
  localparam int PAGE_HALF_W = (ADDR_W - PAGE_W) / 2;

  // address side
  logic                                    addr_active_r;
  logic                                    partial_r;
  logic      [                 PAGE_W-1:0] page_offset_r;
  logic      [            ADDR_W-1:PAGE_W] page_r;
  logic      [            ADDR_W-1:PAGE_W] page_next_r;
  logic      [              PAGE_HALF_W:0] next_low_r;
  logic      [ADDR_W-1:PAGE_W+PAGE_HALF_W] next_high_r;
  logic      [                        1:0] next_wait_r;
  logic      [           BEAT_COUNT_W-1:0] beats_left_r;
  logic      [           BEAT_COUNT_W-1:0] page_room;
  logic      [           BEAT_COUNT_W-1:0] burst_beats;
  logic      [                   PAGE_W:0] offset_sum;
  logic                                    last_burst;
  logic                                    addr_valid_r;
  axi_addr_t                               addr_r;
  logic                                    addr_issue;

  // data side
  logic                                    burst_push_ready;
  logic                                    burst_valid;
  logic                                    burst_pop;
  burst_t                                  burst_head;
  logic      [                        4:0] beat_index_r;
  logic                                    beat_push_ready;
  logic                                    beat_valid;
  logic                                    beat_pop;
  logic      [                 BEAT_W-1:0] beat_head;
  logic                                    data_last;

  // responses
  logic                                    record_push_ready;
  logic                                    record_valid;
  logic                                    record_last;
  logic                                    response_fire;
  logic                                    response_error;
  logic                                    error_r;
  logic                                    job_done_r;
  logic                                    job_error_r;

  // bursts of up to 16 beats that stop at every 4 KiB boundary
  always_comb begin
    page_room   = PAGE_BEATS - BEAT_COUNT_W'(page_offset_r[PAGE_W-1:BEAT_SHIFT]);
    burst_beats = BURST_MAX;
    if (beats_left_r < burst_beats) burst_beats = beats_left_r;
    if (page_room < burst_beats) burst_beats = page_room;
    offset_sum = {1'b0, page_offset_r} + ((PAGE_W + 1)'(burst_beats) << BEAT_SHIFT);
    last_burst = beats_left_r == burst_beats;
  end

  assign addr_issue = addr_active_r && next_wait_r == '0 && (!addr_valid_r || i_wr_addr_ready)
      && burst_push_ready && record_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_active_r <= 1'b0;
      addr_valid_r  <= 1'b0;
      next_wait_r   <= '0;
    end else begin
      if (i_task_valid) next_wait_r <= 2'd2;
      else if (next_wait_r != '0) next_wait_r <= next_wait_r - 1'b1;
      if (i_task_valid) addr_active_r <= 1'b1;
      else if (addr_issue && last_burst) addr_active_r <= 1'b0;
      if (addr_issue) addr_valid_r <= 1'b1;
      else if (i_wr_addr_ready) addr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_task_valid) begin
      partial_r     <= i_task_partial;
      page_offset_r <= i_task_dest[PAGE_W-1:0];
      page_r        <= i_task_dest[ADDR_W-1:PAGE_W];
      beats_left_r  <= i_task_beats;
    end else if (addr_issue) begin
      page_offset_r <= offset_sum[PAGE_W-1:0];
      if (offset_sum[PAGE_W]) page_r <= page_next_r;
      beats_left_r <= beats_left_r - burst_beats;
    end
    if (addr_issue) begin
      addr_r.addr <= {page_r, page_offset_r};
      addr_r.len  <= burst_beats - 1'b1;
    end
  end

  // The next page follows page_r two cycles late, summed in two halves so that no 52-bit carry
  // falls in one cycle. Issue waits for it when a task starts, which costs two cycles a task. Page
  // crossings are at least eight bursts apart, so it has caught up by the next one.
  always_ff @(posedge i_clk) begin
    next_low_r  <= {1'b0, page_r[PAGE_W+PAGE_HALF_W-1:PAGE_W]} + 1'b1;
    next_high_r <= page_r[ADDR_W-1:PAGE_W+PAGE_HALF_W];
    page_next_r <= {next_high_r + next_low_r[PAGE_HALF_W], next_low_r[PAGE_HALF_W-1:0]};
  end

  assign o_wr_addr_valid = addr_valid_r && i_rst_n;
  assign o_wr_addr = addr_r;
  assign o_busy = addr_active_r;

  // data beats, sent in address order


  logic [$clog2(BURST_DEPTH + 1)-1:0] bursts_count_unused;
  logic bursts_full_unused;
  logic bursts_empty_unused;

  ks_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) bursts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(addr_issue),
      .o_push_ready(burst_push_ready),
      .i_push_data ({5'(burst_beats), last_burst && partial_r}),
      .o_pop_valid (burst_valid),
      .i_pop_ready (burst_pop),
      .o_pop_data  (burst_head),
      .o_count     (bursts_count_unused),
      .o_full      (bursts_full_unused),
      .o_empty     (bursts_empty_unused)
  );



  logic beats_full_unused;
  logic beats_empty_unused;

  ks_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_beat_valid),
      .o_push_ready(beat_push_ready),
      .i_push_data (i_beat),
      .o_pop_valid (beat_valid),
      .i_pop_ready (beat_pop),
      .o_pop_data  (beat_head),
      .o_count     (o_beat_count),
      .o_full      (beats_full_unused),
      .o_empty     (beats_empty_unused)
  );

  assign data_last = beat_index_r == burst_head.beats - 1'b1;
  assign o_wr_data_valid = burst_valid && beat_valid && i_rst_n;
  assign o_wr_data.data = beat_head;
  assign o_wr_data.last = data_last;
  assign o_wr_data.strb = data_last && burst_head.partial_last ? STRB_W'({(STRB_W / 2) {1'b1}})
      : '1;
  assign beat_pop = o_wr_data_valid && i_wr_data_ready;
  assign burst_pop = beat_pop && data_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_index_r <= '0;
    else if (burst_pop) beat_index_r <= '0;
    else if (beat_pop) beat_index_r <= beat_index_r + 1'b1;
  end

  // one response a burst, in order; the last burst of a job ends it


  logic [$clog2(RESPONSE_DEPTH + 1)-1:0] records_count_unused;
  logic records_full_unused;
  logic records_empty_unused;

  ks_fifo #(
      .WIDTH(1),
      .DEPTH(RESPONSE_DEPTH)
  ) records (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(addr_issue),
      .o_push_ready(record_push_ready),
      .i_push_data (last_burst),
      .o_pop_valid (record_valid),
      .i_pop_ready (response_fire),
      .o_pop_data  (record_last),
      .o_count     (records_count_unused),
      .o_full      (records_full_unused),
      .o_empty     (records_empty_unused)
  );

  assign o_wr_resp_ready = i_rst_n;
  assign response_fire   = i_wr_resp_valid && o_wr_resp_ready;
  assign response_error  = i_wr_resp inside {2'b10, 2'b11};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r     <= 1'b0;
      job_done_r  <= 1'b0;
      job_error_r <= 1'b0;
    end else begin
      job_done_r <= response_fire && record_last;
      if (response_fire) begin
        job_error_r <= error_r || response_error;
        error_r     <= !record_last && (error_r || response_error);
      end
    end
  end

  assign o_job_done_valid = job_done_r;
  assign o_job_done_error = job_error_r;

`ifndef SYNTHESIS
  a_task_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_task_valid |-> !addr_active_r);
  a_task_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_task_valid |-> i_task_beats != '0);
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> beat_push_ready);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> record_valid);
  a_next_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      addr_issue && offset_sum[PAGE_W] |-> page_next_r == page_r + 1'b1);
  a_burst_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      addr_issue |-> burst_beats != '0 && burst_beats <= BURST_MAX);
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      addr_issue |-> !offset_sum[PAGE_W] || offset_sum[PAGE_W-1:0] == '0);
  a_addr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_addr_valid && !i_wr_addr_ready |=> o_wr_addr_valid && $stable(
      o_wr_addr
  ));
  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));
`endif

endmodule
