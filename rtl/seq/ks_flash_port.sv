module ks_flash_port
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter  int NUM_TAGS      = 128,
    parameter  int FLASH_CREDITS = 32,
    localparam int CREDIT_W      = $clog2(FLASH_CREDITS + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic           [         1:0] i_cmd_valid,
    input  flash_cmd_t     [         1:0] i_cmd,
    output logic                          o_freq_valid,
    input  logic                          i_freq_ready,
    output logic                          o_freq_kind,
    output logic           [        23:0] o_freq_id,
    output logic           [         7:0] o_freq_channel,
    output logic           [         7:0] o_freq_die,
    output logic           [        15:0] o_freq_block,
    output logic           [        15:0] o_freq_page,
    output logic           [        23:0] o_freq_offsets,
    output logic           [        15:0] o_freq_xfer,
    input  logic                          i_fcredit,
    input  logic                          i_fresp_valid,
    output logic                          o_fresp_ready,
    input  logic           [        23:0] i_fresp_id,
    input  logic           [         1:0] i_fresp_status,
    input  logic                          i_report_valid,
    output logic                          o_report_ready,
    input  ingest_report_t                i_report,
    output logic                          o_done_valid,
    input  logic                          i_done_ready,
    output flash_done_t                   o_done,
    output logic                          o_timeout_valid,
    input  logic                          i_timeout_ready,
    output timeout_t                      o_timeout,
    output logic           [    DIES-1:0] o_release,
    output logic           [    DIES-1:0] o_blocked,
    input  logic           [        31:0] i_timeout_cycles,
    input  logic                          i_unblock_valid,
    input  die_t                          i_unblock_die,
    output logic                          o_unblock_done,
    output logic           [CREDIT_W-1:0] o_credits,
    output logic                          o_late,
    output logic                          o_expired
);

  localparam int ENTRIES = 2 * NUM_TAGS;
  localparam logic [7:0] TAG_LIMIT = 8'(NUM_TAGS);
  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_W'(FLASH_CREDITS);
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int TAG_INDEX_W = $clog2(NUM_TAGS);
  localparam int AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_EXPIRE = AGE_W'(5);
  localparam logic [AGE_W-1:0] AGE_UNBLOCK = AGE_W'(21);
  localparam int TICK_W = 30;

  typedef logic [INDEX_W-1:0] entry_index_t;

  // request queues, one per replica
  logic       [                     1:0] queue_valid;
  logic       [                     1:0] queue_pop;
  logic       [                     1:0] queue_ready;
  flash_cmd_t                            queue_head  [2];
  logic       [$clog2(NUM_TAGS + 1)-1:0] queue_count [2];
  logic       [                     1:0] queue_full;
  logic       [                     1:0] queue_empty;

  for (genvar r = 0; r < 2; r++) begin : g_queue
    ks_fifo #(
        .WIDTH($bits(flash_cmd_t)),
        .DEPTH(NUM_TAGS)
    ) queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_cmd_valid[r]),
        .o_push_ready(queue_ready[r]),
        .i_push_data (i_cmd[r]),
        .o_pop_valid (queue_valid[r]),
        .i_pop_ready (queue_pop[r]),
        .o_pop_data  (queue_head[r]),
        .o_count     (queue_count[r]),
        .o_full      (queue_full[r]),
        .o_empty     (queue_empty[r])
    );
  end

  // issue
  logic                          issue_pop;
  logic                          issue_pick;
  logic                          prefer_b_r;
  logic                          stage_valid_r;
  flash_cmd_t                    stage_cmd_r;
  logic                          out_valid_r;
  flash_req_t                    out_req_r;
  die_t                          out_die_r;
  logic                          out_fire;
  logic           [CREDIT_W-1:0] credits_r;
  logic           [CREDIT_W-1:0] credits_nxt;
  logic           [   SEQ_W-1:0] seq_rdata;
  logic           [   SEQ_W-1:0] seq_now;
  logic           [NUM_TAGS-1:0] seq_valid_r;
  flash_req_t                    stage_req;
  request_entry_t                stage_entry;

  assign out_fire = out_valid_r && i_freq_ready;
  assign issue_pick = queue_valid[1] && (prefer_b_r || !queue_valid[0]);
  assign issue_pop  = (queue_valid != 2'b00) && credits_r != '0 && !stage_valid_r
      && (!out_valid_r || out_fire);
  assign queue_pop = issue_pop ? (issue_pick ? 2'b10 : 2'b01) : 2'b00;

  ks_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(NUM_TAGS)
  ) sequence_counts (
      .i_clk    (i_clk),
      .i_wr_en  (stage_valid_r),
      .i_wr_addr(TAG_INDEX_W'(stage_cmd_r.tag)),
      .i_wr_data(seq_now + 1'b1),
      .i_rd_en  (issue_pop),
      .i_rd_addr(TAG_INDEX_W'(queue_head[issue_pick].tag)),
      .o_rd_data(seq_rdata)
  );

  // A tag whose count was never written since reset starts at zero.
  assign seq_now = seq_valid_r[TAG_INDEX_W'(stage_cmd_r.tag)] ? seq_rdata : '0;

  always_comb begin
    stage_req.kind = stage_cmd_r.kind;
    stage_req.id.tag = 8'(stage_cmd_r.tag);
    stage_req.id.kind = stage_cmd_r.kind;
    stage_req.id.replica = stage_cmd_r.replica;
    stage_req.id.seq = seq_now;
    stage_req.locator = stage_cmd_r.locator;
    stage_req.offsets = stage_cmd_r.offsets;
    stage_req.xfer = stage_cmd_r.xfer;
    stage_entry.kind = stage_cmd_r.kind;
    stage_entry.seq = seq_now;
    stage_entry.die = die_index(stage_cmd_r.locator.channel[3:0], stage_cmd_r.locator.die[2:0]);
    stage_entry.slot = stage_cmd_r.xfer.slot;
    stage_entry.gen = stage_cmd_r.xfer.gen;
  end

  always_comb begin
    credits_nxt = credits_r;
    if (i_fcredit && !issue_pop) credits_nxt = credits_r + 1'b1;
    else if (!i_fcredit && issue_pop) credits_nxt = credits_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_b_r    <= 1'b0;
      stage_valid_r <= 1'b0;
      out_valid_r   <= 1'b0;
      credits_r     <= CREDIT_W'(FLASH_CREDITS);
      seq_valid_r   <= '0;
    end else begin
      if (issue_pop) prefer_b_r <= !issue_pick;
      stage_valid_r <= issue_pop;
      if (stage_valid_r) begin
        out_valid_r <= 1'b1;
        seq_valid_r[TAG_INDEX_W'(stage_cmd_r.tag)] <= 1'b1;
      end else if (out_fire) begin
        out_valid_r <= 1'b0;
      end
      credits_r <= credits_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_pop) stage_cmd_r <= queue_head[issue_pick];
    if (stage_valid_r) begin
      out_req_r <= stage_req;
      out_die_r <= stage_entry.die;
    end
  end

  assign o_freq_valid   = out_valid_r && i_rst_n;
  assign o_freq_kind    = out_req_r.kind;
  assign o_freq_id      = out_req_r.id;
  assign o_freq_channel = out_req_r.locator.channel;
  assign o_freq_die     = out_req_r.locator.die;
  assign o_freq_block   = out_req_r.locator.block;
  assign o_freq_page    = out_req_r.locator.page;
  assign o_freq_offsets = out_req_r.offsets;
  assign o_freq_xfer    = out_req_r.xfer;
  assign o_credits      = credits_r;

  // request table
  logic           [ENTRIES-1:0] outstanding_r;
  logic           [ENTRIES-1:0] outstanding_nxt;
  entry_index_t                 out_index;
  entry_index_t                 lookup_index;
  request_entry_t               lookup_entry;

  assign out_index = {TAG_INDEX_W'(out_req_r.id.tag), out_req_r.id.replica};

  ks_ram_1r1w #(
      .WIDTH($bits(request_entry_t)),
      .DEPTH(ENTRIES)
  ) requests (
      .i_clk    (i_clk),
      .i_wr_en  (stage_valid_r),
      .i_wr_addr({TAG_INDEX_W'(stage_cmd_r.tag), stage_cmd_r.replica}),
      .i_wr_data(stage_entry),
      .i_rd_en  (1'b1),
      .i_rd_addr(lookup_index),
      .o_rd_data(lookup_entry)
  );

  // response and packet end lookup, served in turn
  req_id_t                    fresp_id;
  logic                       fresp_known;
  logic                       report_turn_r;
  logic                       report_first;
  logic                       fresp_take;
  logic                       report_take;
  logic                       lookup_take;
  logic                       lookup_valid_r;
  logic                       lookup_report_r;
  logic                       lookup_known_r;
  entry_index_t               lookup_index_r;
  req_kind_e                  lookup_kind_r;
  logic           [SEQ_W-1:0] lookup_seq_r;
  logic                       lookup_fail_r;
  slot_t                      lookup_slot_r;
  gen_t                       lookup_gen_r;
  packet_status_e             lookup_packet_r;
  sweight_t                   lookup_sweight_r;
  zcount_t                    lookup_zcount_r;
  logic                       lookup_live;
  logic                       match;
  logic                       release_die;
  logic                       late_now;
  flash_done_t                done_push_data;

  assign fresp_id = i_fresp_id;
  assign fresp_known = fresp_id.tag < TAG_LIMIT;

  // o_fresp_ready comes from flops only, so the response port has no path through to it
  assign report_first = i_report_valid && report_turn_r;
  assign o_fresp_ready = i_rst_n && !report_first;
  assign o_report_ready = i_rst_n && (report_turn_r || !i_fresp_valid);
  assign fresp_take = i_fresp_valid && !report_first;
  assign report_take = i_report_valid && !fresp_take;
  assign lookup_take = fresp_take || report_take;
  assign lookup_index   = fresp_take ? {TAG_INDEX_W'(fresp_id.tag), fresp_id.replica}
                                     : {TAG_INDEX_W'(i_report.tag), i_report.replica};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
      report_turn_r  <= 1'b0;
    end else begin
      lookup_valid_r <= lookup_take;
      if (fresp_take) report_turn_r <= 1'b1;
      else if (report_take) report_turn_r <= 1'b0;
    end
  end

  // An unknown tag still takes the lookup, so that its drop is counted in the same stage as
  // every other late response and two late responses in a row give two counts.
  always_ff @(posedge i_clk) begin
    if (lookup_take) begin
      lookup_report_r  <= !fresp_take;
      lookup_known_r   <= !fresp_take || fresp_known;
      lookup_index_r   <= lookup_index;
      lookup_kind_r    <= fresp_id.kind;
      lookup_seq_r     <= fresp_id.seq;
      lookup_fail_r    <= i_fresp_status != RESP_OK;
      lookup_slot_r    <= i_report.slot;
      lookup_gen_r     <= i_report.gen;
      lookup_packet_r  <= i_report.status;
      lookup_sweight_r <= i_report.sweight;
      lookup_zcount_r  <= i_report.zcount;
    end
  end

  logic [DIES-1:0] active_r;
  logic [DIES-1:0] blocked_r;
  logic [DIES-1:0] pending_r;

  // An expired request stays in the table until its timeout is served, so a response that meets
  // it in that window is rejected by the pending bit of its die.
  assign lookup_live = outstanding_r[lookup_index_r] && !pending_r[lookup_entry.die];

  always_comb begin
    match = 1'b0;
    release_die = 1'b0;
    if (lookup_valid_r && lookup_live) begin
      if (lookup_report_r) begin
        match = lookup_entry.kind == KIND_TRANSFER
            && lookup_entry.slot == lookup_slot_r
            && lookup_entry.gen == lookup_gen_r;
        release_die = match;
      end else begin
        match = lookup_known_r && lookup_entry.kind == lookup_kind_r
            && lookup_entry.seq == lookup_seq_r && (lookup_kind_r == KIND_SENSE || lookup_fail_r);
        release_die = match && lookup_fail_r;
      end
    end
  end

  assign late_now = lookup_valid_r && !lookup_report_r && !match;

  always_comb begin
    done_push_data.tag     = tag_t'(lookup_index_r[INDEX_W-1:1]);
    done_push_data.replica = lookup_index_r[0];
    done_push_data.kind    = lookup_report_r ? KIND_TRANSFER : lookup_kind_r;
    done_push_data.report  = lookup_report_r;
    done_push_data.fail    = !lookup_report_r && lookup_fail_r;
    done_push_data.packet  = lookup_packet_r;
    done_push_data.sweight = lookup_sweight_r;
    done_push_data.zcount  = lookup_zcount_r;
  end

  logic done_room;
  logic [$clog2(ENTRIES + 1)-1:0] dones_count;
  logic dones_full;
  logic dones_empty;
  logic [$clog2(ENTRIES + 1)-1:0] timeouts_count;
  logic timeouts_full;
  logic timeouts_empty;

  ks_fifo #(
      .WIDTH($bits(flash_done_t)),
      .DEPTH(ENTRIES)
  ) dones (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(match),
      .o_push_ready(done_room),
      .i_push_data (done_push_data),
      .o_pop_valid (o_done_valid),
      .i_pop_ready (i_done_ready),
      .o_pop_data  (o_done),
      .o_count     (dones_count),
      .o_full      (dones_full),
      .o_empty     (dones_empty)
  );

  // timeout tick, rounded up so that four ticks never span less than the timeout
  logic [      31:0] timeout_r;
  logic              timeout_changed_r;
  logic [TICK_W-1:0] tick_last_r;
  logic [TICK_W-1:0] tick_count_r;
  logic              tick;

  assign tick = tick_count_r == tick_last_r;

  // A changed TIMEOUT clears the count in the cycle its period reaches tick_last_r, so the first
  // tick after a write comes one new period later. TIMEOUT is at least 64, so (TIMEOUT - 1) / 4 is
  // the rounded-up period minus one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r         <= 32'd64;
      timeout_changed_r <= 1'b0;
      tick_last_r       <= TICK_W'(15);
      tick_count_r      <= '0;
    end else begin
      timeout_r         <= i_timeout_cycles;
      timeout_changed_r <= timeout_r != i_timeout_cycles;
      tick_last_r       <= TICK_W'((timeout_r - 32'd1) >> 2);
      if (timeout_changed_r || tick) tick_count_r <= '0;
      else tick_count_r <= tick_count_r + 1'b1;
    end
  end

  // per-die age counters; a die carries at most one outstanding request
  logic [AGE_W-1:0] age_r           [DIES];
  logic [ DIES-1:0] fire_now;
  logic [ DIES-1:0] complete_now;
  logic [ DIES-1:0] expire;
  logic [ DIES-1:0] unblock;
  logic [ DIES-1:0] serve_clear;
  logic [ DIES-1:0] unblock_request;
  logic             unblock_now;

  always_comb begin
    fire_now = '0;
    complete_now = '0;
    if (out_fire) fire_now[out_die_r] = 1'b1;
    if (match) complete_now[lookup_entry.die] = 1'b1;
  end

  assign unblock_now = i_unblock_valid && !pending_r[i_unblock_die];

  always_comb begin
    unblock_request = '0;
    if (unblock_now) unblock_request[i_unblock_die] = 1'b1;
  end

  always_comb begin
    for (int d = 0; d < DIES; d++) begin
      expire[d] = tick && active_r[d] && age_r[d] == AGE_EXPIRE - 1'b1 && !complete_now[d];
      unblock[d] = blocked_r[d] && !pending_r[d] && (age_r[d] >= AGE_UNBLOCK || unblock_request[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      blocked_r <= '0;
      pending_r <= '0;
    end else begin
      active_r  <= (active_r & ~complete_now & ~expire) | fire_now;
      blocked_r <= (blocked_r & ~unblock) | expire;
      pending_r <= (pending_r & ~serve_clear) | expire;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < DIES; d++) begin
      if (!i_rst_n) age_r[d] <= '0;
      else if (fire_now[d]) age_r[d] <= '0;
      else if (tick && (active_r[d] || blocked_r[d]) && age_r[d] != '1) age_r[d] <= age_r[d] + 1'b1;
    end
  end

  assign o_release      = (complete_now & {DIES{release_die}}) | expire;
  assign o_blocked      = blocked_r;
  assign o_unblock_done = unblock_now;

  // outstanding requests
  logic         serve_valid_r;
  die_t         serve_die_r;
  die_owner_t   serve_owner;
  entry_index_t serve_index;

  assign serve_index = {TAG_INDEX_W'(serve_owner.tag), serve_owner.replica};

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (match) outstanding_nxt[lookup_index_r] = 1'b0;
    if (serve_valid_r) outstanding_nxt[serve_index] = 1'b0;
    if (out_fire) outstanding_nxt[out_index] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_nxt;
  end

  // expired requests are served one at a time into the timeout queue
  logic            serve_start;
  die_t            serve_pick;
  logic            pick_valid_r;
  die_t            pick_r;
  logic            timeout_room;
  logic [DIES-1:0] serve_candidates;

  // The pick is registered a cycle ahead so the owners read starts from a register. The die
  // being served is masked, so a registered pick always names a die that is still pending.
  assign serve_candidates = pending_r & ~serve_clear;

  always_comb begin
    serve_pick = '0;
    for (int d = DIES - 1; d >= 0; d--) begin
      if (serve_candidates[d]) serve_pick = die_t'(d);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_valid_r <= 1'b0;
    else pick_valid_r <= serve_candidates != '0;
  end

  always_ff @(posedge i_clk) begin
    pick_r <= serve_pick;
  end

  assign serve_start = pick_valid_r && !serve_valid_r;

  ks_ram_1r1w #(
      .WIDTH($bits(die_owner_t)),
      .DEPTH(DIES)
  ) owners (
      .i_clk    (i_clk),
      .i_wr_en  (out_fire),
      .i_wr_addr(out_die_r),
      .i_wr_data({out_req_r.id.tag[TAG_W-1:0], out_req_r.id.replica, out_req_r.kind}),
      .i_rd_en  (serve_start),
      .i_rd_addr(pick_r),
      .o_rd_data(serve_owner)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) serve_valid_r <= 1'b0;
    else serve_valid_r <= serve_start;
  end

  always_ff @(posedge i_clk) begin
    if (serve_start) serve_die_r <= pick_r;
  end

  always_comb begin
    serve_clear = '0;
    if (serve_valid_r) serve_clear[serve_die_r] = 1'b1;
  end

  ks_fifo #(
      .WIDTH($bits(timeout_t)),
      .DEPTH(ENTRIES)
  ) timeouts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(serve_valid_r),
      .o_push_ready(timeout_room),
      .i_push_data (serve_owner),
      .o_pop_valid (o_timeout_valid),
      .i_pop_ready (i_timeout_ready),
      .o_pop_data  (o_timeout),
      .o_count     (timeouts_count),
      .o_full      (timeouts_full),
      .o_empty     (timeouts_empty)
  );

  assign o_late    = late_now;
  assign o_expired = serve_valid_r;

  // queue status not needed by the logic
  logic unused_status;
  assign unused_status = ^{queue_count[0], queue_count[1], queue_full, queue_empty, dones_count,
      dones_full, dones_empty, timeouts_count, timeouts_full, timeouts_empty};

`ifndef SYNTHESIS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cmd_valid & ~queue_ready) == 2'b00);
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match |-> done_room);
  a_timeout_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve_valid_r |-> timeout_room);
  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_pop |-> credits_r != '0);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_LIMIT);
  a_one_request_per_die :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_fire |-> !active_r[out_die_r] && !blocked_r[out_die_r]);
  a_one_request_per_replica :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire |-> !outstanding_r[out_index]);
  a_freq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_freq_valid && !i_freq_ready |=> o_freq_valid && $stable(
      o_freq_id
  ));
  a_tick_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick_count_r <= tick_last_r);
  a_serve_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_valid_r |-> pending_r[serve_die_r]);
  a_expire_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (expire & blocked_r) == '0);
  a_report_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_report_valid && !o_report_ready |=> i_report_valid && o_report_ready);
  a_fresp_ready_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fresp_ready |=> o_fresp_ready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_freq_valid && !o_fresp_ready && !o_report_ready);
`endif

endmodule
