module ks_cal_track
  import ks_pkg::*;
  import ks_cal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // region 0x4, decoded in ks_calib
    input  logic                  i_write,
    input  logic [           9:0] i_offset,
    input  logic [   TRACK_W-1:0] i_wdata,
    input  logic                  i_clear,
    output logic                  o_known,
    output logic [CSR_DATA_W-1:0] o_rdata,

    // claimed frame
    input  class_t        i_class       [REPLICAS],
    input  logic          i_weighted    [REPLICAS],
    input  sense_record_t i_record      [REPLICAS],
    input  frame_row_t    i_counts      [REPLICAS],
    input  logic          i_commit_start,
    input  logic          i_commit_quiet,
    input  logic          i_frame_add,
    output logic          o_pattern_use [REPLICAS],

    // pattern counts of a moved class
    output logic   o_pattern_clear,
    output class_t o_pattern_clear_class,

    // derivation
    input  logic i_derive_idle,
    output logic o_derive_hold,

    // shadow tables
    output logic   o_lock_req,
    input  logic   i_lock_grant,
    output logic   o_wr_valid,
    output class_t o_wr_class,
    output logic   o_swap_valid,
    input  logic   i_swap_pending,

    // sequencer mirror
    output logic          o_track_valid,
    output track_change_t o_track_change
);

  localparam int SUM_W = FRAME_COUNT_W + 1;
  localparam int BOTH_W = FRAME_COUNT_W + 2;
  localparam int PRODUCT_W = TRACK_LOG_W + TRACK_GAIN_W;
  localparam int SCALED_W = PRODUCT_W - TRACK_GAIN_SHIFT;
  localparam int WIDE_W = 10;

  typedef enum logic [3:0] {
    MOVE_IDLE,
    MOVE_LOG,
    MOVE_DIFF,
    MOVE_SCALE,
    MOVE_STEP,
    MOVE_OFFSET,
    MOVE_CHECK,
    MOVE_WAIT,
    MOVE_LOCK,
    MOVE_WRITE,
    MOVE_SWAP,
    MOVE_SETTLE,
    MOVE_CHANGE
  } move_state_e;

  // registers
  logic                             enable_r;
  track_count_t                     min_count_r;
  logic          [TRACK_GAIN_W-1:0] gain_r;
  logic          [TRACK_BAND_W-1:0] dead_band_r;
  logic          [TRACK_STEP_W-1:0] step_max_r;
  logic          [TRACK_STEP_W-1:0] limit_r;
  logic          [  CSR_DATA_W-1:0] moves_r;
  class_t                           select_r;

  // per class state
  offset_t                          offset_r         [DIE_CLASSES];
  track_count_t                     low_r            [DIE_CLASSES];
  track_count_t                     high_r           [DIE_CLASSES];
  offset_t                          anchor_r         [DIE_CLASSES];
  logic          [ DIE_CLASSES-1:0] anchored_r;
  logic          [ DIE_CLASSES-1:0] pending_r;
  logic          [ DIE_CLASSES-1:0] pending_nxt;

  // firmware writes
  logic                             offset_write;
  class_t                           offset_class;
  logic                             ctrl_write;
  logic                             disable_write;
  logic                             firmware_change;
  logic          [ DIE_CLASSES-1:0] discard;
  logic          [ DIE_CLASSES-1:0] cancel;

  // frame addition
  logic          [       SUM_W-1:0] low_add_r        [   REPLICAS];
  logic          [       SUM_W-1:0] high_add_r       [   REPLICAS];
  logic          [      BOTH_W-1:0] low_both_r;
  logic          [      BOTH_W-1:0] high_both_r;
  logic                             same_class;
  logic                             eligible         [   REPLICAS];
  logic                             hit              [   REPLICAS];
  logic                             anchored_b;
  offset_t                          anchor_b;
  logic                             set_anchor       [   REPLICAS];
  logic                             update           [   REPLICAS];
  logic          [      BOTH_W-1:0] low_inc          [   REPLICAS];
  logic          [      BOTH_W-1:0] high_inc         [   REPLICAS];
  track_count_t                     low_new          [   REPLICAS];
  track_count_t                     high_new         [   REPLICAS];

  // registered sums and the move decision
  logic                             sum_valid_r      [   REPLICAS];
  class_t                           sum_class_r      [   REPLICAS];
  track_count_t                     sum_low_r        [   REPLICAS];
  track_count_t                     sum_high_r       [   REPLICAS];
  logic                             decide_valid_r   [   REPLICAS];
  logic                             decide           [   REPLICAS];

  // move engine
  move_state_e                      move_state_r;
  move_state_e                      move_state_nxt;
  class_t                           candidate;
  logic                             move_take;
  logic                             move_cancel;
  logic                             move_cancelled_r;
  logic                             move_equal;
  logic                             move_apply;
  logic                             move_finish;
  class_t                           move_class_r;
  track_count_t                     move_low_r;
  track_count_t                     move_high_r;
  offset_t                          move_anchor_r;
  offset_t                          move_offset_r;
  logic          [TRACK_GAIN_W-1:0] move_gain_r;
  logic          [TRACK_BAND_W-1:0] move_dead_band_r;
  logic          [TRACK_STEP_W-1:0] move_step_max_r;
  logic          [TRACK_STEP_W-1:0] move_limit_r;
  logic          [ TRACK_LOG_W-1:0] log_low_r;
  logic          [ TRACK_LOG_W-1:0] log_high_r;
  logic                             low_zero_r;
  logic                             high_zero_r;
  logic          [   TRACK_LOG_W:0] difference;
  logic                             negative_r;
  logic          [ TRACK_LOG_W-1:0] magnitude_r;
  logic                             inside_r;
  logic          [   PRODUCT_W-1:0] product_r;
  logic          [    SCALED_W-1:0] scaled;
  logic                             product_unused;
  logic          [TRACK_STEP_W-1:0] limited;
  offset_t                          step_r;
  logic signed   [      WIDE_W-1:0] wide;
  logic signed   [      WIDE_W-1:0] limit_wide;
  logic          [ TRACK_LOG_W-1:0] magnitude;
  offset_t                          new_offset_r;

  // change pulse
  logic                             change_valid_r;
  track_change_t                    change_r;

  // register decode
  assign offset_write = i_write && i_offset[9:CLASS_W] == REG_TRACK_OFFSET[9:CLASS_W];
  assign offset_class = class_t'(i_offset[CLASS_W-1:0]);
  assign ctrl_write = i_write && i_offset == REG_TRACK_CTRL;
  assign disable_write = ctrl_write && !i_wdata[0];
  assign firmware_change = offset_write || ctrl_write;

  // classes whose counts are dropped, and whose move is cancelled
  always_comb begin
    discard = i_clear ? '1 : '0;
    if (offset_write) discard[offset_class] = 1'b1;
    cancel = disable_write ? '1 : discard;
  end

  always_comb begin
    o_known = 1'b1;
    o_rdata = '0;
    case (i_offset)
      REG_TRACK_CTRL: o_rdata[0] = enable_r;
      REG_TRACK_MIN_COUNT: o_rdata[TRACK_W-1:0] = min_count_r;
      REG_TRACK_GAIN: o_rdata[TRACK_GAIN_W-1:0] = gain_r;
      REG_TRACK_DEAD_BAND: o_rdata[TRACK_BAND_W-1:0] = dead_band_r;
      REG_TRACK_STEP_MAX: o_rdata[TRACK_STEP_W-1:0] = step_max_r;
      REG_TRACK_LIMIT: o_rdata[TRACK_STEP_W-1:0] = limit_r;
      REG_TRACK_MOVES: o_rdata = moves_r;
      REG_TRACK_SELECT: o_rdata[CLASS_W-1:0] = select_r;
      REG_TRACK_LOW: o_rdata[TRACK_W-1:0] = low_r[select_r];
      REG_TRACK_HIGH: o_rdata[TRACK_W-1:0] = high_r[select_r];
      REG_TRACK_STATE: begin
        o_rdata[7:0] = anchored_r[select_r] ? unsigned'(anchor_r[select_r]) : '0;
        o_rdata[8]   = anchored_r[select_r];
        o_rdata[9]   = pending_r[select_r];
      end
      default: begin
        if (i_offset[9:CLASS_W] == REG_TRACK_OFFSET[9:CLASS_W])
          o_rdata[7:0] = unsigned'(offset_r[offset_class]);
        else o_known = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r    <= 1'b0;
      min_count_r <= TRACK_MIN_COUNT_RESET;
      gain_r      <= TRACK_GAIN_RESET;
      dead_band_r <= TRACK_DEAD_BAND_RESET;
      step_max_r  <= TRACK_STEP_MAX_RESET;
      limit_r     <= TRACK_LIMIT_RESET;
      select_r    <= '0;
    end else if (i_write) begin
      case (i_offset)
        REG_TRACK_CTRL: enable_r <= i_wdata[0];
        REG_TRACK_MIN_COUNT:
        min_count_r <= i_wdata[TRACK_W-1:0] == '0 ? track_count_t'(1) : i_wdata[TRACK_W-1:0];
        REG_TRACK_GAIN: gain_r <= i_wdata[TRACK_GAIN_W-1:0];
        REG_TRACK_DEAD_BAND: dead_band_r <= i_wdata[TRACK_BAND_W-1:0];
        REG_TRACK_STEP_MAX: step_max_r <= i_wdata[TRACK_STEP_W-1:0];
        REG_TRACK_LIMIT: limit_r <= i_wdata[TRACK_STEP_W-1:0];
        REG_TRACK_SELECT: select_r <= i_wdata[CLASS_W-1:0];
        default: ;
      endcase
    end
  end

  // pattern-count rule at the start of a commit
  for (genvar r = 0; r < REPLICAS; r++) begin : g_pattern_use
    assign o_pattern_use[r] = i_weighted[r] &&
        (!enable_r || (i_record[r].level && i_record[r].hard == offset_r[i_class[r]]));
  end

  // The pair sums follow the frame counts while the commit machine is idle. The counts are final
  // a cycle before the commit start, so the sum of both replicas is added from the pair sums.
  always_ff @(posedge i_clk) begin
    if (i_commit_quiet || i_commit_start) begin
      for (int r = 0; r < REPLICAS; r++) begin
        low_add_r[r]  <= SUM_W'(i_counts[r][BIN_LOW_UPPER]) + SUM_W'(i_counts[r][BIN_LOW_LOWER]);
        high_add_r[r] <= SUM_W'(i_counts[r][BIN_HIGH_UPPER]) + SUM_W'(i_counts[r][BIN_HIGH_LOWER]);
      end
    end
    if (i_commit_start) begin
      low_both_r  <= BOTH_W'(low_add_r[0]) + BOTH_W'(low_add_r[1]);
      high_both_r <= BOTH_W'(high_add_r[0]) + BOTH_W'(high_add_r[1]);
    end
  end

  // tracking addition, replica A first
  assign same_class = i_class[0] == i_class[1];

  for (genvar r = 0; r < REPLICAS; r++) begin : g_eligible
    assign eligible[r] = i_frame_add && enable_r && i_weighted[r] && i_record[r].level &&
        !pending_r[i_class[r]];
  end

  // replica B sees the anchor that replica A has just set in a shared class
  assign anchored_b = anchored_r[i_class[1]] || (same_class && eligible[0]);
  assign anchor_b = anchored_r[i_class[1]] ? anchor_r[i_class[1]] : i_record[0].hard;

  assign hit[0] = eligible[0] &&
      (!anchored_r[i_class[0]] || anchor_r[i_class[0]] == i_record[0].hard);
  assign hit[1] = eligible[1] && (!anchored_b || anchor_b == i_record[1].hard);
  assign set_anchor[0] = eligible[0] && !anchored_r[i_class[0]];
  assign set_anchor[1] = eligible[1] && !anchored_b;
  assign update[0] = hit[0] || (hit[1] && same_class);
  assign update[1] = hit[1] && !same_class;

  always_comb begin
    case ({
      hit[0], hit[1] && same_class
    })
      2'b10: begin
        low_inc[0]  = BOTH_W'(low_add_r[0]);
        high_inc[0] = BOTH_W'(high_add_r[0]);
      end
      2'b01: begin
        low_inc[0]  = BOTH_W'(low_add_r[1]);
        high_inc[0] = BOTH_W'(high_add_r[1]);
      end
      2'b11: begin
        low_inc[0]  = low_both_r;
        high_inc[0] = high_both_r;
      end
      default: begin
        low_inc[0]  = '0;
        high_inc[0] = '0;
      end
    endcase
    low_inc[1]  = BOTH_W'(low_add_r[1]);
    high_inc[1] = BOTH_W'(high_add_r[1]);
  end

  // The counts of the claimed classes are selected a cycle ahead, so the addition starts from
  // registers. Between two additions a class count changes only by a clear, which the registered
  // flag stands for, and an addition never follows a claim or another addition in the next cycle.
  for (genvar r = 0; r < REPLICAS; r++) begin : g_add
    logic [TRACK_W:0] low_sum;
    logic [TRACK_W:0] high_sum;
    track_count_t     low_selected_r;
    track_count_t     high_selected_r;
    logic             selected_cleared_r;

    always_ff @(posedge i_clk) begin
      low_selected_r     <= low_r[i_class[r]];
      high_selected_r    <= high_r[i_class[r]];
      selected_cleared_r <= discard[i_class[r]] || (move_finish && move_class_r == i_class[r]);
    end

    assign low_sum = (TRACK_W + 1)'(selected_cleared_r ? '0 : low_selected_r) +
        (TRACK_W + 1)'(low_inc[r]);
    assign high_sum = (TRACK_W + 1)'(selected_cleared_r ? '0 : high_selected_r) +
        (TRACK_W + 1)'(high_inc[r]);

`ifndef SYNTHESIS
    a_selected_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        update[r] |-> (selected_cleared_r ? '0 : low_selected_r) == low_r[i_class[r]]
        && (selected_cleared_r ? '0 : high_selected_r) == high_r[i_class[r]]);
`endif

    assign low_new[r] = low_sum[TRACK_W] ? '1 : low_sum[TRACK_W-1:0];
    assign high_new[r] = high_sum[TRACK_W] ? '1 : high_sum[TRACK_W-1:0];
  end

  // The sums of an addition are registered and written a cycle later, because the saturating
  // add and the write of 32 classes do not fit one cycle in the large build. A write of
  // TRACK_OFFSET in the cycle of the addition or the next drops the registered sums, so the class
  // ends up cleared. The move's own clear never meets an addition, which skips pending classes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < DIE_CLASSES; c++) begin
        low_r[c]    <= '0;
        high_r[c]   <= '0;
        anchor_r[c] <= '0;
      end
      anchored_r <= '0;
    end else begin
      for (int c = 0; c < DIE_CLASSES; c++) begin
        if (discard[c] || (move_finish && move_class_r == class_t'(c))) begin
          low_r[c]      <= '0;
          high_r[c]     <= '0;
          anchored_r[c] <= 1'b0;
        end else begin
          for (int r = 0; r < REPLICAS; r++) begin
            if (sum_valid_r[r] && sum_class_r[r] == class_t'(c)) begin
              low_r[c]  <= sum_low_r[r];
              high_r[c] <= sum_high_r[r];
            end
            if (set_anchor[r] && i_class[r] == class_t'(c)) begin
              anchor_r[c]   <= i_record[r].hard;
              anchored_r[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // registered sums, then the move decision a cycle after their write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < REPLICAS; r++) begin
        sum_valid_r[r]    <= 1'b0;
        decide_valid_r[r] <= 1'b0;
      end
    end else begin
      for (int r = 0; r < REPLICAS; r++) begin
        sum_valid_r[r]    <= update[r] && !discard[i_class[r]];
        decide_valid_r[r] <= sum_valid_r[r] && !discard[sum_class_r[r]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REPLICAS; r++) begin
      if (update[r]) begin
        sum_class_r[r] <= i_class[r];
        sum_low_r[r]   <= low_new[r];
        sum_high_r[r]  <= high_new[r];
      end
    end
  end

  for (genvar r = 0; r < REPLICAS; r++) begin : g_decide
    assign decide[r] = decide_valid_r[r] && enable_r && !cancel[sum_class_r[r]] &&
        (TRACK_W + 1)'(sum_low_r[r]) + (TRACK_W + 1)'(sum_high_r[r]) >=
        (TRACK_W + 1)'(min_count_r);
  end

  always_comb begin
    pending_nxt = pending_r;
    for (int r = 0; r < REPLICAS; r++) if (decide[r]) pending_nxt[sum_class_r[r]] = 1'b1;
    if (move_finish) pending_nxt[move_class_r] = 1'b0;
    pending_nxt = pending_nxt & ~cancel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= pending_nxt;
  end

  // move engine, lowest pending class first
  always_comb begin
    candidate = '0;
    for (int c = DIE_CLASSES - 1; c >= 0; c--) if (pending_r[c]) candidate = class_t'(c);
  end

  assign move_take = move_state_r == MOVE_IDLE && enable_r && pending_r != '0 && !cancel[candidate];
  assign move_cancel = move_state_r != MOVE_IDLE && cancel[move_class_r];
  assign move_equal = move_state_r == MOVE_CHECK && new_offset_r == move_offset_r && !move_cancel;
  assign move_apply = move_state_r == MOVE_CHANGE && !move_cancel && i_commit_quiet &&
      !firmware_change;
  assign move_finish = move_equal || move_apply;

  always_comb begin
    move_state_nxt = move_state_r;
    case (move_state_r)
      MOVE_IDLE: if (move_take) move_state_nxt = MOVE_LOG;
      MOVE_LOG: move_state_nxt = MOVE_DIFF;
      MOVE_DIFF: move_state_nxt = MOVE_SCALE;
      MOVE_SCALE: move_state_nxt = MOVE_STEP;
      MOVE_STEP: move_state_nxt = MOVE_OFFSET;
      MOVE_OFFSET: move_state_nxt = MOVE_CHECK;
      MOVE_CHECK: move_state_nxt = new_offset_r == move_offset_r ? MOVE_IDLE : MOVE_WAIT;
      MOVE_WAIT: if (i_derive_idle) move_state_nxt = MOVE_LOCK;
      MOVE_LOCK: if (i_lock_grant) move_state_nxt = MOVE_WRITE;
      MOVE_WRITE: move_state_nxt = MOVE_SWAP;
      MOVE_SWAP: move_state_nxt = MOVE_SETTLE;
      MOVE_SETTLE: begin
        if (!i_swap_pending) begin
          move_state_nxt = move_cancelled_r || move_cancel ? MOVE_IDLE : MOVE_CHANGE;
        end
      end
      MOVE_CHANGE: if (move_apply) move_state_nxt = MOVE_IDLE;
      default: move_state_nxt = MOVE_IDLE;
    endcase

    // Until the entries are written a cancel drops the move. Once they are written the swap
    // still goes ahead, so the class keeps the reset table, and only the offset change is lost.
    if (move_cancel && !(move_state_r inside {MOVE_WRITE, MOVE_SWAP, MOVE_SETTLE})) begin
      move_state_nxt = MOVE_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_state_r     <= MOVE_IDLE;
      move_cancelled_r <= 1'b0;
    end else begin
      move_state_r <= move_state_nxt;
      if (move_state_nxt == MOVE_IDLE) move_cancelled_r <= 1'b0;
      else if (move_cancel) move_cancelled_r <= 1'b1;
    end
  end

  // step arithmetic, one stage a state
  assign difference = (TRACK_LOG_W + 1)'(log_low_r) - (TRACK_LOG_W + 1)'(log_high_r);
  assign scaled = product_r[PRODUCT_W-1:TRACK_GAIN_SHIFT];
  assign product_unused = ^product_r[TRACK_GAIN_SHIFT-1:0];
  assign limited = scaled > SCALED_W'(move_step_max_r) ? move_step_max_r : scaled[TRACK_STEP_W-1:0];
  assign magnitude = difference[TRACK_LOG_W] ? TRACK_LOG_W'(-difference) :
      difference[TRACK_LOG_W-1:0];
  assign wide = WIDE_W'(move_anchor_r) - WIDE_W'(step_r);
  assign limit_wide = signed'(WIDE_W'(move_limit_r));

  always_ff @(posedge i_clk) begin
    if (move_take) begin
      move_class_r     <= candidate;
      move_low_r       <= low_r[candidate];
      move_high_r      <= high_r[candidate];
      move_anchor_r    <= anchor_r[candidate];
      move_offset_r    <= offset_r[candidate];
      move_gain_r      <= gain_r;
      move_dead_band_r <= dead_band_r;
      move_step_max_r  <= step_max_r;
      move_limit_r     <= limit_r;
    end

    if (move_state_r == MOVE_LOG) begin
      log_low_r   <= track_log(move_low_r);
      log_high_r  <= track_log(move_high_r);
      low_zero_r  <= move_low_r == '0;
      high_zero_r <= move_high_r == '0;
    end

    if (move_state_r == MOVE_DIFF) begin
      negative_r  <= difference[TRACK_LOG_W];
      magnitude_r <= magnitude;
      inside_r    <= magnitude <= move_dead_band_r;
    end

    if (move_state_r == MOVE_SCALE) product_r <= magnitude_r * move_gain_r;

    if (move_state_r == MOVE_STEP) begin
      if (low_zero_r) step_r <= -offset_t'(move_step_max_r);
      else if (high_zero_r) step_r <= offset_t'(move_step_max_r);
      else if (inside_r) step_r <= '0;
      else if (negative_r) step_r <= -offset_t'(limited);
      else step_r <= offset_t'(limited);
    end

    if (move_state_r == MOVE_OFFSET) begin
      if (wide > limit_wide) new_offset_r <= offset_t'(move_limit_r);
      else if (wide < -limit_wide) new_offset_r <= -offset_t'(move_limit_r);
      else new_offset_r <= offset_t'(wide);
    end
  end

  // The move takes the tables only while no derivation runs, and holds a new derivation off
  // until T has changed. A walk that read the class before the change would derive its entries
  // from reads at the old offset.
  assign o_derive_hold = move_state_r inside {MOVE_LOCK, MOVE_WRITE, MOVE_SWAP, MOVE_SETTLE,
      MOVE_CHANGE};
  assign o_lock_req = (move_state_r == MOVE_LOCK || move_state_r == MOVE_WRITE) && i_rst_n;
  assign o_wr_valid = move_state_r == MOVE_WRITE && i_rst_n;
  assign o_wr_class = move_class_r;
  assign o_swap_valid = move_state_r == MOVE_SWAP && i_rst_n;
  assign o_pattern_clear = move_apply;
  assign o_pattern_clear_class = move_class_r;

  // offsets, move count and the change pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < DIE_CLASSES; c++) offset_r[c] <= '0;
      moves_r <= '0;
    end else begin
      if (offset_write) offset_r[offset_class] <= offset_t'(i_wdata[7:0]);
      else if (move_apply) offset_r[move_class_r] <= new_offset_r;
      if (move_apply) moves_r <= moves_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) change_valid_r <= 1'b0;
    else change_valid_r <= firmware_change || move_apply;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) change_r <= '0;
    else if (offset_write)
      change_r <= '{enable: 1'b0, class_id: offset_class, value: offset_t'(i_wdata[7:0])};
    else if (ctrl_write) change_r <= '{enable: 1'b1, class_id: '0, value: offset_t'(i_wdata[0])};
    else if (move_apply)
      change_r <= '{enable: 1'b0, class_id: move_class_r, value: new_offset_r};
  end

  assign o_track_valid  = change_valid_r && i_rst_n;
  assign o_track_change = change_r;

`ifndef SYNTHESIS
  a_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(firmware_change && move_apply));
  a_pending_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != '0 |-> enable_r);
  a_no_addition_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(update[0] && pending_r[i_class[0]]) && !(update[1] && pending_r[i_class[1]]));
  a_move_writes_under_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid || o_swap_valid |-> i_lock_grant);
  a_move_takes_tables_after_derivation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_state_r == MOVE_WAIT && move_state_nxt == MOVE_LOCK |-> i_derive_idle);
  a_move_swap_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_valid |=> i_swap_pending);
  a_change_after_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_apply |-> !i_swap_pending);
  a_change_outside_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_apply |-> i_commit_quiet);
  a_change_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_apply |-> new_offset_r <= offset_t'(move_limit_r) && new_offset_r >= -offset_t'(move_limit_r));
  a_move_class_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_state_r != MOVE_IDLE && !move_cancelled_r |-> pending_r[move_class_r]);
  a_step_within_step_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move_state_r == MOVE_OFFSET |-> step_r <= offset_t'(move_step_max_r) &&
      step_r >= -offset_t'(move_step_max_r));
  a_change_pulse_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_track_valid |-> $past(
      firmware_change || move_apply
  ));

  for (genvar r = 0; r < REPLICAS; r++) begin : g_pair_sums
    a_pair_sums_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_start |->
        low_add_r[r] == SUM_W'(i_counts[r][BIN_LOW_UPPER]) + SUM_W'(i_counts[r][BIN_LOW_LOWER]) &&
        high_add_r[r] == SUM_W'(i_counts[r][BIN_HIGH_UPPER]) + SUM_W'(i_counts[r][BIN_HIGH_LOWER]));
  end

  // cancel phases: pending only, step arithmetic, waiting for the tables, entries written,
  // change held
  logic move_computing;
  logic move_waiting;
  logic move_written;

  assign move_computing = move_state_r inside {MOVE_LOG, MOVE_DIFF, MOVE_SCALE, MOVE_STEP,
      MOVE_OFFSET, MOVE_CHECK};
  assign move_waiting = move_state_r == MOVE_WAIT || move_state_r == MOVE_LOCK;
  assign move_written = move_state_r inside {MOVE_WRITE, MOVE_SWAP, MOVE_SETTLE};

  c_move_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move_apply);
  c_move_equal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move_equal);
  c_cancel_write_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_write && pending_r[offset_class] &&
      (move_state_r == MOVE_IDLE || move_class_r != offset_class));
  c_cancel_write_computing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_write && move_computing && move_class_r == offset_class);
  c_cancel_write_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_write && move_waiting && move_class_r == offset_class);
  c_cancel_write_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_write && move_written && move_class_r == offset_class);
  c_cancel_write_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_write && move_state_r == MOVE_CHANGE && move_class_r == offset_class);
  c_cancel_disable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      disable_write && move_state_r != MOVE_IDLE);
  c_cancel_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && move_state_r != MOVE_IDLE);
  c_move_waits_for_firmware :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (move_state_r == MOVE_LOCK && !i_lock_grant && !i_swap_pending) [* 3]);
  c_change_delayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      move_state_r == MOVE_CHANGE && !move_cancel && i_commit_quiet && firmware_change);
  c_write_meets_addition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_write && (update[0] || update[1]) &&
      (offset_class == i_class[0] || offset_class == i_class[1]));
`endif

endmodule
