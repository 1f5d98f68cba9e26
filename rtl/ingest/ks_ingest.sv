module ks_ingest
  import ks_pkg::*;
  import ks_ingest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sense stream
    input  logic                    i_s_tvalid,
    output logic                    o_s_tready,
    input  logic     [STREAM_W-1:0] i_s_tdata,
    input  logic                    i_s_tlast,
    input  xfer_id_t                i_s_tuser,

    // first-beat check against the slot table
    output logic       o_start_valid,
    output xfer_id_t   o_start_xfer,
    input  logic       i_start_rsp_valid,
    input  start_rsp_t i_start_rsp,

    input code_params_t i_params[NUM_PARAMS],

    // column view
    output logic                       o_cv_en,
    output code_id_t                   o_cv_code,
    output version_t                   o_cv_version,
    output logic          [CIRC_W-1:0] o_cv_index,
    input  logic                       i_cv_valid,
    input  column_entry_t              i_cv_entry,

    // soft-buffer writes
    output logic                   o_wr_valid,
    output write_req_t             o_wr_req,
    output logic       [LANES-1:0] o_wr_data  [PLANES],
    input  logic                   i_wr_grant,
    input  logic                   i_wr_reject,

    // packet reports
    output logic           o_report_valid,
    input  logic           i_report_ready,
    output ingest_report_t o_report,

    // counter events
    output logic [1:0] o_dropped,
    output logic       o_short,
    output logic       o_long
);

  localparam int WORDS_MAX = Z_MAX / STREAM_W;
  localparam int WORD_W = $clog2(WORDS_MAX);
  localparam int PLANE_W = $clog2(PLANES);
  localparam int PART_W = $clog2(STREAM_W + 1);
  localparam int CTX_DEPTH = 2;
  localparam int HALF = LANES / 2;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_PENDING,
    MODE_ACTIVE,
    MODE_DRAIN
  } mode_e;

  typedef struct packed {
    logic [STREAM_W-1:0] data;
    logic                last;
    xfer_id_t            user;
  } beat_t;

  // input register
  beat_t in_beat;
  beat_t a_beat;
  logic  a_valid;
  logic  a_ready;
  logic  a_fire;

  assign in_beat = '{data: i_s_tdata, last: i_s_tlast, user: i_s_tuser};

  ks_skid #(
      .WIDTH($bits(beat_t))
  ) input_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_s_tvalid),
      .o_ready(o_s_tready),
      .i_data (in_beat),
      .o_valid(a_valid),
      .i_ready(a_ready),
      .o_data (a_beat)
  );

  // packet state of the beat at the input register
  mode_e                         mode_r;
  mode_e                         mode_now;
  mode_e                         mode_nxt;
  logic                          start_pass;
  logic                          abort;
  logic                          first_beat;
  logic           [ PLANE_W-1:0] plane_r;
  logic           [  WORD_W-1:0] word_r;
  column_t                       column_r;
  logic           [  WORD_W-1:0] word_max;
  logic                          completes_column;
  logic                          expected_last;
  logic                          needs_room;
  logic                          b_loading;
  logic                          room;

  // packet context, taken when the first beat reaches the second stage
  xfer_id_t                      ctx_xfer_r;
  tag_t                          ctx_tag_r;
  code_id_t                      ctx_code_r;
  version_t                      ctx_version_r;
  logic                          ctx_z256_r;
  column_t                       ctx_last_column_r;
  logic           [    CIRC_W:0] ctx_circulants_r;
  code_params_t                  rsp_params;
  logic                          rsp_params_unused;

  // second stage
  logic                          b_valid_r;
  logic           [STREAM_W-1:0] b_data_r;
  xfer_id_t                      b_user_r;
  logic                          b_first_r;
  logic                          b_active_r;
  logic           [ PLANE_W-1:0] b_plane_r;
  logic           [  WORD_W-1:0] b_word_r;
  column_t                       b_column_r;
  logic                          b_completes_r;
  logic                          b_end_r;
  packet_status_e                b_status_r;
  logic                          b_live;
  xfer_id_t                      xfer_now;
  tag_t                          tag_now;
  logic           [   KEY_W-1:0] key_r;
  logic           [   KEY_W-1:0] key_now;
  logic           [STREAM_W-1:0] clean;
  logic           [   LANES-1:0] planes_r          [PLANES];
  logic           [   LANES-1:0] planes_now        [PLANES];
  logic           [   LANES-1:0] planes_out        [PLANES];

  // write register
  logic                          w_valid_r;
  write_req_t                    w_req_r;
  logic           [   LANES-1:0] w_data_r          [PLANES];
  tag_t                          w_tag_r;
  logic                          w_load;
  logic                          w_done;

  // zero count
  logic                          part_valid_r;
  logic                          part_first_r;
  logic           [  PART_W-1:0] part_r;
  logic           [  PART_W-1:0] part_now;
  zcount_t                       zcount_r;
  zcount_t                       zcount_final_r;
  logic                          zcount_ready_r;
  logic                          capture1_r;
  logic                          capture2_r;

  // hard planes to the syndrome accumulator
  logic                          hard_push;
  hard_entry_t                   hard_entry;
  logic                          hard_almost_full;
  logic                          flush_pending_r;
  logic                          push_column;
  logic                          push_end;
  logic                          push_flush;

  // reports
  logic                          ctx_push;
  report_ctx_t                   ctx_in;
  logic                          ctx_full;
  logic                          ctx_ready_unused;
  logic           [         1:0] ctx_count_unused;
  logic                          ctx_empty_unused;
  logic                          ctx_valid;
  report_ctx_t                   ctx_head;
  logic                          result_valid;
  sweight_t                      result;
  logic                          pair;
  logic                          report_valid_r;
  ingest_report_t                report_r;

  // input stage control
  assign start_pass = i_start_rsp_valid && i_start_rsp.pass;
  assign abort = i_wr_reject && !w_req_r.end_packet;

  always_comb begin
    mode_now = mode_r;
    if (mode_r == MODE_PENDING) mode_now = start_pass ? MODE_ACTIVE : MODE_DRAIN;
    if (abort && mode_now == MODE_ACTIVE) mode_now = MODE_DRAIN;
  end

  assign first_beat = mode_now == MODE_IDLE;
  assign word_max = ctx_z256_r ? WORD_W'(WORDS_MAX - 1) : WORD_W'(WORDS_MAX / 2 - 1);
  assign completes_column = plane_r == PLANE_W'(PLANES - 1) && word_r == word_max;
  assign expected_last = completes_column && column_r == ctx_last_column_r;

  // The outcome of a first beat is known only a cycle later, so a one-beat packet reserves the
  // write register as if it were active.
  assign needs_room = first_beat ? a_beat.last :
      mode_now == MODE_ACTIVE && (completes_column || a_beat.last);
  // A beat in the second stage may still load the write register, so the next beat that needs it
  // waits a cycle. Only a short packet or a one-beat packet right after a load meets this. A word
  // answered in this cycle leaves the register free for the beat behind.
  assign b_loading = b_valid_r && (b_completes_r || b_end_r);
  assign room = (!w_valid_r || w_done) && !b_loading && !hard_almost_full && !flush_pending_r;
  assign a_ready = !needs_room || room;
  assign a_fire = a_valid && a_ready;

  assign o_start_valid = a_fire && first_beat;
  assign o_start_xfer = a_beat.user;

  always_comb begin
    mode_nxt = mode_now;
    if (a_fire) begin
      case (mode_now)
        MODE_IDLE: mode_nxt = a_beat.last ? MODE_IDLE : MODE_PENDING;
        MODE_ACTIVE: begin
          if (a_beat.last) mode_nxt = MODE_IDLE;
          else if (expected_last) mode_nxt = MODE_DRAIN;
        end
        MODE_DRAIN: if (a_beat.last) mode_nxt = MODE_IDLE;
        default: mode_nxt = mode_now;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= MODE_IDLE;
      plane_r  <= '0;
      word_r   <= '0;
      column_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      if (a_fire) begin
        if (a_beat.last) begin
          plane_r  <= '0;
          word_r   <= '0;
          column_r <= '0;
        end else if (mode_now != MODE_DRAIN) begin
          if (plane_r == PLANE_W'(PLANES - 1)) begin
            plane_r <= '0;
            if (word_r == word_max) begin
              word_r   <= '0;
              column_r <= column_r + 1'b1;
            end else begin
              word_r <= word_r + 1'b1;
            end
          end else begin
            plane_r <= plane_r + 1'b1;
          end
        end
      end
    end
  end

  // second stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_fire) begin
      b_data_r      <= a_beat.data;
      b_user_r      <= a_beat.user;
      b_first_r     <= first_beat;
      b_active_r    <= mode_now == MODE_ACTIVE;
      b_plane_r     <= plane_r;
      b_word_r      <= word_r;
      b_column_r    <= column_r;
      b_completes_r <= !first_beat && completes_column;
      b_end_r       <= a_beat.last || (!first_beat && expected_last);
      if (a_beat.last) b_status_r <= (!first_beat && expected_last) ? PACKET_OK : PACKET_SHORT;
      else b_status_r <= PACKET_LONG;
    end
  end

  assign b_live = b_valid_r && (b_first_r ? start_pass : b_active_r) && !abort;
  assign xfer_now = b_first_r ? b_user_r : ctx_xfer_r;
  assign tag_now = b_first_r ? i_start_rsp.tag : ctx_tag_r;
  assign rsp_params = i_params[param_index(i_start_rsp.code, i_start_rsp.version)];
  assign rsp_params_unused = rsp_params.valid ^ (^rsp_params.mb);

  // The packet's transfer id is shown to the allocator between words, so it is reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_z256_r        <= 1'b1;
      ctx_last_column_r <= '0;
      ctx_xfer_r        <= '0;
    end else if (b_valid_r && b_first_r) begin
      ctx_z256_r        <= rsp_params.z256;
      ctx_last_column_r <= rsp_params.nb - 1'b1;
      ctx_xfer_r        <= b_user_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r && b_first_r) begin
      ctx_tag_r        <= i_start_rsp.tag;
      ctx_code_r       <= i_start_rsp.code;
      ctx_version_r    <= i_start_rsp.version;
      ctx_circulants_r <= rsp_params.circulants;
    end
  end

  // descramble and gather the planes of a column
  assign key_now = b_first_r ? i_start_rsp.key : key_r;
  assign clean   = b_data_r ^ key_now;

  always_comb begin
    for (int p = 0; p < PLANES; p++) planes_now[p] = planes_r[p];
    planes_now[b_plane_r][b_word_r*STREAM_W+:STREAM_W] = clean;
    for (int p = 0; p < PLANES; p++) begin
      planes_out[p] = planes_now[p];
      if (!ctx_z256_r) planes_out[p][LANES-1:HALF] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_live) begin
      key_r <= (b_plane_r == PLANE_W'(PLANES - 1)) ? xorshift_step(key_now) : key_now;
      for (int p = 0; p < PLANES; p++) planes_r[p] <= planes_now[p];
    end
  end

  // write register
  assign w_load = b_live && (b_completes_r || b_end_r);
  assign w_done = i_wr_grant || i_wr_reject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b1;
    end else if (w_done) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_req_r.xfer       <= xfer_now;
      w_req_r.column     <= b_column_r;
      w_req_r.data_en    <= b_completes_r;
      w_req_r.end_packet <= b_end_r;
      w_req_r.status     <= b_status_r;
      w_tag_r            <= tag_now;
      for (int p = 0; p < PLANES; p++) w_data_r[p] <= planes_out[p];
    end
  end

  // Every word waits for room to file its outcome. A packet end is answered no earlier than two
  // cycles after its last beat, when its zero count is complete, so it need not wait for it.
  assign o_wr_valid = w_valid_r && !ctx_full;
  // Between words the port shows the transfer id of its packet, so the allocator has already
  // checked it when the packet's first word is loaded.
  always_comb begin
    o_wr_req = w_req_r;
    if (!w_valid_r) o_wr_req.xfer = ctx_xfer_r;
  end

  assign o_wr_data = w_data_r;

  // zero count of the hard plane as delivered
  ks_popcount #(
      .WIDTH(STREAM_W)
  ) zero_bits (
      .i_bits (~b_data_r),
      .o_count(part_now)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r   <= 1'b0;
      capture1_r     <= 1'b0;
      capture2_r     <= 1'b0;
      zcount_ready_r <= 1'b0;
    end else begin
      part_valid_r <= b_live && b_plane_r == '0;
      capture1_r   <= b_live && b_end_r;
      capture2_r   <= capture1_r;
      if (w_done && w_req_r.end_packet) zcount_ready_r <= 1'b0;
      else if (capture2_r) zcount_ready_r <= 1'b1;
    end
  end

  // The last part of a packet is added two cycles after its beat, before the next packet's first
  // part, so the count is taken exactly then.
  always_ff @(posedge i_clk) begin
    part_first_r <= b_first_r;
    part_r       <= part_now;
    if (part_valid_r) zcount_r <= (part_first_r ? '0 : zcount_r) + ZC_W'(part_r);
    if (capture2_r) zcount_final_r <= zcount_r;
  end

  // hard planes and packet ends to the syndrome accumulator
  assign push_column = b_live && b_completes_r;
  assign push_end = b_live && b_end_r && !b_completes_r;
  assign push_flush = flush_pending_r && !push_column && !push_end;
  assign hard_push = push_column || push_end || push_flush;

  always_comb begin
    hard_entry            = '0;
    hard_entry.column     = push_column;
    hard_entry.first      = push_column && b_column_r == '0;
    hard_entry.last       = b_end_r;
    hard_entry.code       = ctx_code_r;
    hard_entry.version    = ctx_version_r;
    hard_entry.circulants = ctx_circulants_r;
    hard_entry.z256       = ctx_z256_r;
    hard_entry.hard       = planes_out[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pending_r <= 1'b0;
    end else if (abort) begin
      flush_pending_r <= 1'b1;
    end else if (push_flush && !hard_almost_full) begin
      flush_pending_r <= 1'b0;
    end
  end

  ks_ingest_syndrome engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (hard_push && !(push_flush && hard_almost_full)),
      .i_push        (hard_entry),
      .o_almost_full (hard_almost_full),
      .o_cv_en       (o_cv_en),
      .o_cv_code     (o_cv_code),
      .o_cv_version  (o_cv_version),
      .o_cv_index    (o_cv_index),
      .i_cv_valid    (i_cv_valid),
      .i_cv_entry    (i_cv_entry),
      .o_result_valid(result_valid),
      .i_result_ready(pair),
      .o_result      (result)
  );

  // outcome of each received packet, in packet order
  assign ctx_push = (w_done && w_req_r.end_packet) || abort;

  always_comb begin
    ctx_in                = '0;
    ctx_in.send           = i_wr_grant && w_req_r.end_packet;
    ctx_in.report.tag     = w_tag_r;
    ctx_in.report.slot    = w_req_r.xfer.slot;
    ctx_in.report.replica = w_req_r.xfer.replica;
    ctx_in.report.gen     = w_req_r.xfer.gen;
    ctx_in.report.status  = w_req_r.status;
    ctx_in.report.zcount  = zcount_ready_r ? zcount_final_r : zcount_r;
  end

  ks_fifo #(
      .WIDTH($bits(report_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) outcome_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ctx_push),
      .o_push_ready(ctx_ready_unused),
      .i_push_data (ctx_in),
      .o_pop_valid (ctx_valid),
      .i_pop_ready (pair),
      .o_pop_data  (ctx_head),
      .o_count     (ctx_count_unused),
      .o_full      (ctx_full),
      .o_empty     (ctx_empty_unused)
  );

  // pair each outcome with its syndrome weight
  assign pair = ctx_valid && result_valid && (!ctx_head.send || !report_valid_r || i_report_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
    end else if (pair && ctx_head.send) begin
      report_valid_r <= 1'b1;
    end else if (i_report_ready) begin
      report_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair && ctx_head.send) begin
      report_r         <= ctx_head.report;
      report_r.sweight <= result;
    end
  end

  assign o_report_valid = report_valid_r && i_rst_n;
  assign o_report = report_r;

  // counter events
  assign o_dropped = 2'(b_valid_r && b_first_r && !start_pass) + 2'(i_wr_reject);
  assign o_short = i_wr_grant && w_req_r.end_packet && w_req_r.status == PACKET_SHORT;
  assign o_long = i_wr_grant && w_req_r.end_packet && w_req_r.status == PACKET_LONG;

`ifndef SYNTHESIS
  a_start_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_rsp_valid == (b_valid_r && b_first_r));
  a_write_outcome_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_done |-> o_wr_valid);
  a_write_outcome_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_grant && i_wr_reject));
  logic [PLANES*LANES-1:0] w_flat;

  assign w_flat = {w_data_r[2], w_data_r[1], w_data_r[0]};

  a_write_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && w_valid_r && !w_done |=> w_valid_r && $stable(
      w_req_r
  ) && $stable(
      w_flat
  ));
  a_write_data_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |=> $stable(w_flat));
  a_write_register_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_load |-> !w_valid_r);
  a_column_waits_for_accumulator :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid && needs_room && (hard_almost_full || flush_pending_r) |-> !a_fire);
  a_end_after_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_done && w_req_r.end_packet |-> zcount_ready_r || capture2_r);
  a_outcome_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_push |-> !ctx_full);
  a_abort_mid_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |-> mode_r == MODE_ACTIVE);
  a_report_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid && !i_report_ready |=> o_report_valid && $stable(
      o_report
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready && !o_report_valid);
`endif

endmodule
