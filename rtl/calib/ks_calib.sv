module ks_calib
  import ks_pkg::*;
  import ks_mapper_pkg::*;
  import ks_cal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // dispatch
    input logic        i_dispatch_valid,
    input decode_job_t i_dispatch,

    // slot of the claimed frame
    output logic  o_hold_valid,
    output slot_t o_hold_slot,
    output logic  o_release_valid,

    // writeback CRC read
    input  logic                i_read_start,
    input  tag_t                i_read_tag,
    input  slot_t               i_read_slot,
    input  logic                i_read_z256,
    input  logic                i_read_valid,
    input  column_t             i_read_column,
    input  logic    [LANES-1:0] i_read_data,
    input  logic                i_crc_valid,
    input  logic                i_crc_good,
    output logic                o_claimed_read,

    // soft buffer
    output logic    o_cal_rd_valid,
    input  logic    i_cal_rd_ready,
    output slot_t   o_cal_rd_slot,
    output column_t o_cal_rd_column,
    input  logic    i_cal_rd_data_valid,

    // shared read bus of the soft buffer, registered in the count
    input logic [LANES-1:0] i_rd_data[REPLICAS][PLANES],

    // shadow tables
    output logic       o_lock_req,
    input  logic       i_lock_grant,
    output logic       o_wr_valid,
    output class_t     o_wr_class,
    output llr_table_t o_wr_table,
    output logic       o_swap_valid,
    input  logic       i_swap_pending,
    output logic       o_irq,

    // offset changes to the sequencer
    output logic          o_track_valid,
    output track_change_t o_track_change,

    // region 0x4
    input  csr_req_t i_csr_req,
    output csr_rsp_t o_csr_rsp
);

  typedef enum logic [3:0] {
    COMMIT_IDLE,
    COMMIT_READ_A,
    COMMIT_LOAD_A,
    COMMIT_SUM_A,
    COMMIT_CARRY_A,
    COMMIT_WRITE_A,
    COMMIT_READ_B,
    COMMIT_LOAD_B,
    COMMIT_SUM_B,
    COMMIT_CARRY_B,
    COMMIT_WRITE_B,
    COMMIT_END
  } commit_state_e;

  typedef enum logic [1:0] {
    DERIVE_IDLE,
    DERIVE_WAIT,
    DERIVE_WALK,
    DERIVE_SWAP
  } derive_state_e;

  // registers
  logic                              enable_r;
  count_t                            min_count_r;
  logic          [      SCALE_W-1:0] scale_r;
  logic          [      SINCE_W-1:0] threshold_r;
  logic          [CLASS_W+BIN_W-1:0] select_r;
  count_t                            frames_r;
  logic          [      SINCE_W-1:0] since_r;
  logic                              derive_write;
  logic                              clear_write;

  // claim
  logic                              claimed_r;
  tag_t                              claim_tag_r;
  slot_t                             claim_slot_r;
  class_t                            claim_class_r       [REPLICAS];
  logic                              claim_used_r        [REPLICAS];
  sense_record_t                     claim_record_r      [REPLICAS];
  logic                              claim_take;
  logic                              hold_valid_r;
  logic                              reading_r;
  logic                              decided_r;
  logic                              good_r;
  logic                              read_match;
  logic                              frame_end;
  logic                              counting_busy;
  frame_row_t                        frame_counts        [REPLICAS];

  // count storage, a valid bit per class so that reset and clear need not touch the RAM
  logic          [  DIE_CLASSES-1:0] class_valid_r;
  logic                              store_read;
  class_t                            store_read_class;
  count_row_t                        store_data;
  logic                              store_valid_r;
  count_row_t                        row;
  count_row_t                        row_r;
  count_row_t                        sum_row;
  logic          [         BINS-1:0] sum_carry;
  logic          [         BINS-1:0] carry_r;
  count_row_t                        carry_row;
  logic                              commit_read;
  logic                              walk_read;
  logic                              count_read;
  logic                              count_pending_r;
  logic                              count_read_r;
  frame_row_t                        add_r;
  class_t                            commit_class_r;
  commit_state_e                     commit_state_r;
  commit_state_e                     commit_state_nxt;
  logic                              commit_pending_r;
  logic                              commit_start;
  logic                              commit_write;
  logic                              same_class;
  logic                              commit_cleared_r;
  logic                              commit_cancel;
  logic                              store_write_r;
  logic                              store_write;
  logic                              frame_add;
  logic                              pattern_use         [REPLICAS];
  logic                              count_used_r        [REPLICAS];
  logic                              commit_quiet;

  // derivation
  derive_state_e                     derive_state_r;
  derive_state_e                     derive_state_nxt;
  logic                              derive_start;
  logic                              walk_start;
  logic                              walk_done;
  logic                              walk_busy;
  class_t                            walk_class;
  logic                              derive_wr_valid;
  class_t                            derive_wr_class;
  llr_table_t                        derive_wr_table;
  logic                              derive_lock_req;
  logic                              derive_grant;

  // threshold tracking
  logic                              derive_hold;
  logic                              move_lock_req;
  logic                              move_wr_valid;
  class_t                            move_wr_class;
  logic                              move_swap_valid;
  logic                              pattern_clear;
  class_t                            pattern_clear_class;
  logic                              track_known;
  logic          [   CSR_DATA_W-1:0] track_value;

  // register access
  logic                              csr_hit;
  logic                              csr_write;
  logic          [              9:0] offset;
  logic                              csr_selected;
  logic                              csr_known;
  logic          [   CSR_DATA_W-1:0] csr_value;
  logic                              count_request;
  logic          [        BIN_W-1:0] selected_bin;

  logic                              dispatch_unused;

  // writeback CRC read, registered at the port
  logic                              read_start_r;
  tag_t                              read_tag_r;
  slot_t                             read_slot_r;
  logic                              read_z256_r;
  logic                              read_valid_r;
  column_t                           read_column_r;
  logic          [        LANES-1:0] read_data_r;
  logic                              crc_valid_r;
  logic                              crc_good_r;

  // claim at dispatch, while enabled and idle
  assign dispatch_unused = ^{i_dispatch.code, i_dispatch.version, i_dispatch.budget, i_dispatch.dest};
  assign claim_take = i_dispatch_valid && enable_r && !claimed_r;
  assign o_hold_valid = hold_valid_r && i_rst_n;
  assign o_hold_slot = claim_slot_r;

  always_ff @(posedge i_clk) begin
    if (claim_take) begin
      claim_tag_r       <= i_dispatch.tag;
      claim_slot_r      <= i_dispatch.slot;
      claim_class_r[0]  <= i_dispatch.class_a;
      claim_class_r[1]  <= i_dispatch.class_b;
      claim_used_r[0]   <= i_dispatch.weight_a != WEIGHT_ZERO;
      claim_used_r[1]   <= i_dispatch.weight_b != WEIGHT_ZERO;
      claim_record_r[0] <= i_dispatch.record_a;
      claim_record_r[1] <= i_dispatch.record_b;
    end
  end

  // The hold leaves a cycle after the dispatch, so the dispatch handshake ends here. The load
  // of the claimed slot takes far longer than a cycle, so the hold still comes before its end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_valid_r <= 1'b0;
    else hold_valid_r <= claim_take;
  end

  // The writeback's read enters through registers, so the soft reads that it starts leave from
  // registers and do not pass through this unit in one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_start_r <= 1'b0;
      read_valid_r <= 1'b0;
      crc_valid_r  <= 1'b0;
    end else begin
      read_start_r <= i_read_start;
      read_valid_r <= i_read_valid;
      crc_valid_r  <= i_crc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_start) begin
      read_tag_r  <= i_read_tag;
      read_slot_r <= i_read_slot;
      read_z256_r <= i_read_z256;
    end
    if (i_read_valid) begin
      read_column_r <= i_read_column;
      read_data_r   <= i_read_data;
    end
    if (i_crc_valid) crc_good_r <= i_crc_good;
  end

  // the claimed frame is the one read from the slot it holds
  assign read_match = read_start_r && claimed_r && !reading_r && !decided_r &&
      read_slot_r == claim_slot_r && read_tag_r == claim_tag_r;
  assign frame_end = decided_r && !counting_busy;
  assign o_claimed_read = reading_r;
  assign o_release_valid = frame_end && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claimed_r        <= 1'b0;
      reading_r        <= 1'b0;
      decided_r        <= 1'b0;
      good_r           <= 1'b0;
      commit_pending_r <= 1'b0;
    end else begin
      if (claim_take) claimed_r <= 1'b1;
      else if (frame_end && !good_r) claimed_r <= 1'b0;
      else if (commit_state_r == COMMIT_END) claimed_r <= 1'b0;
      if (read_match) reading_r <= 1'b1;
      else if (crc_valid_r) reading_r <= 1'b0;
      if (reading_r && crc_valid_r) begin
        decided_r <= 1'b1;
        good_r    <= crc_good_r;
      end else if (frame_end) begin
        decided_r <= 1'b0;
      end
      if (frame_end && good_r) commit_pending_r <= 1'b1;
      else if (commit_start) commit_pending_r <= 1'b0;
    end
  end

  ks_cal_count count (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (read_match),
      .i_z256         (read_z256_r),
      .i_column_valid (read_valid_r && reading_r),
      .i_column       (read_column_r),
      .i_decoded      (read_data_r),
      .o_rd_valid     (o_cal_rd_valid),
      .o_rd_column    (o_cal_rd_column),
      .i_rd_data_valid(i_cal_rd_data_valid),
      .i_rd_data      (i_rd_data),
      .o_counts       (frame_counts),
      .o_busy         (counting_busy)
  );

  assign o_cal_rd_slot = claim_slot_r;

  // commit, one class at a time, never while a derivation walks the counts
  assign same_class = count_used_r[0] && count_used_r[1] && claim_class_r[0] == claim_class_r[1];
  assign commit_start = commit_state_r == COMMIT_IDLE && commit_pending_r &&
      (derive_state_r == DERIVE_IDLE || (derive_state_r == DERIVE_WAIT && !derive_grant));
  assign commit_quiet = commit_state_r == COMMIT_IDLE && !commit_start;

  // the replicas that add pattern counts are fixed for the whole commit
  always_ff @(posedge i_clk) begin
    if (commit_start) count_used_r <= pattern_use;
  end

  assign commit_write = commit_state_r == COMMIT_WRITE_A || commit_state_r == COMMIT_WRITE_B;
  assign commit_read  = commit_state_r == COMMIT_READ_A || commit_state_r == COMMIT_READ_B;

  always_comb begin
    commit_state_nxt = commit_state_r;
    case (commit_state_r)
      COMMIT_IDLE: begin
        if (commit_start) begin
          if (pattern_use[0]) commit_state_nxt = COMMIT_READ_A;
          else if (pattern_use[1]) commit_state_nxt = COMMIT_READ_B;
          else commit_state_nxt = COMMIT_END;
        end
      end
      COMMIT_READ_A: commit_state_nxt = COMMIT_LOAD_A;
      COMMIT_LOAD_A: commit_state_nxt = COMMIT_SUM_A;
      COMMIT_SUM_A: commit_state_nxt = COMMIT_CARRY_A;
      COMMIT_CARRY_A: commit_state_nxt = COMMIT_WRITE_A;
      COMMIT_WRITE_A:
      commit_state_nxt = count_used_r[1] && !same_class ? COMMIT_READ_B : COMMIT_END;
      COMMIT_READ_B: commit_state_nxt = COMMIT_LOAD_B;
      COMMIT_LOAD_B: commit_state_nxt = COMMIT_SUM_B;
      COMMIT_SUM_B: commit_state_nxt = COMMIT_CARRY_B;
      COMMIT_CARRY_B: commit_state_nxt = COMMIT_WRITE_B;
      COMMIT_WRITE_B: commit_state_nxt = COMMIT_END;
      COMMIT_END: commit_state_nxt = COMMIT_IDLE;
      default: commit_state_nxt = COMMIT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_state_r <= COMMIT_IDLE;
    else commit_state_r <= commit_state_nxt;
  end

  // A CLEAR during a commit drops its remaining writes and its frame increments, so the frame
  // counts as added before the CLEAR. The state machine still runs to the end to free the claim.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_cleared_r <= 1'b0;
    else if (commit_state_r == COMMIT_END) commit_cleared_r <= 1'b0;
    else if (clear_write && commit_state_r != COMMIT_IDLE) commit_cleared_r <= 1'b1;
  end

  assign commit_cancel = clear_write || commit_cleared_r;
  assign store_write = store_write_r && !clear_write;
  assign frame_add = commit_state_r == COMMIT_END && !commit_cancel;

  // The macro's write enable is a register, so a CLEAR in the write cycle itself still writes
  // the RAM. The valid bit of the class is cleared in that cycle, which hides the row.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) store_write_r <= 1'b0;
    else
      store_write_r <= (commit_state_r == COMMIT_CARRY_A || commit_state_r == COMMIT_CARRY_B) &&
        !commit_cancel;
  end

  // One read port: a walk or a commit first, a CAL_COUNT read when the port is free. Data
  // returns the cycle after the read, masked by the valid bit of its class.
  assign count_read = count_pending_r && !walk_read && !commit_read;
  assign store_read = walk_read || commit_read || count_read;

  always_comb begin
    if (walk_read) store_read_class = walk_class;
    else if (commit_read) store_read_class = commit_class_r;
    else store_read_class = select_r[CLASS_W-1:0];
  end

  ks_ram_1r1w #(
      .WIDTH($bits(count_row_t)),
      .DEPTH(DIE_CLASSES)
  ) store (
      .i_clk    (i_clk),
      .i_wr_en  (store_write_r),
      .i_wr_addr(commit_class_r),
      .i_wr_data(row_r),
      .i_rd_en  (store_read),
      .i_rd_addr(store_read_class),
      .o_rd_data(store_data)
  );

  always_ff @(posedge i_clk) begin
    if (store_read)
      store_valid_r <= class_valid_r[store_read_class] && !clear_write &&
          !(pattern_clear && pattern_clear_class == store_read_class);
  end

  assign row = store_valid_r ? store_data : '0;

  always_ff @(posedge i_clk) begin
    if (commit_state_nxt == COMMIT_READ_A) commit_class_r <= claim_class_r[0];
    if (commit_state_nxt == COMMIT_READ_B) commit_class_r <= claim_class_r[1];
    if (commit_state_r == COMMIT_LOAD_A || commit_state_r == COMMIT_LOAD_B) row_r <= row;
    if (commit_state_r == COMMIT_SUM_A || commit_state_r == COMMIT_SUM_B) begin
      row_r   <= sum_row;
      carry_r <= sum_carry;
    end
    if (commit_state_r == COMMIT_CARRY_A || commit_state_r == COMMIT_CARRY_B) row_r <= carry_row;
    if (commit_read) begin
      for (int bin = 0; bin < BINS; bin++) begin
        if (commit_state_r == COMMIT_READ_B) add_r[bin] <= frame_counts[1][bin];
        else if (same_class) add_r[bin] <= frame_counts[0][bin] + frame_counts[1][bin];
        else add_r[bin] <= frame_counts[0][bin];
      end
    end
  end

  // The saturating add of 32 bits takes two cycles to meet the clock. The low bits, as wide as a
  // frame count, are summed first, and their carries then go into the high bits, which saturate.
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      logic [FRAME_COUNT_W:0] low;
      logic [COUNT_W-FRAME_COUNT_W:0] high;
      low = (FRAME_COUNT_W + 1)'(row_r[bin][FRAME_COUNT_W-1:0]) + (FRAME_COUNT_W + 1)'(add_r[bin]);
      sum_row[bin] = {row_r[bin][COUNT_W-1:FRAME_COUNT_W], low[FRAME_COUNT_W-1:0]};
      sum_carry[bin] = low[FRAME_COUNT_W];
      high = (COUNT_W - FRAME_COUNT_W + 1)'(row_r[bin][COUNT_W-1:FRAME_COUNT_W]) +
          (COUNT_W - FRAME_COUNT_W + 1)'(carry_r[bin]);
      carry_row[bin] = high[COUNT_W-FRAME_COUNT_W] ? '1 :
          {high[COUNT_W-FRAME_COUNT_W-1:0], row_r[bin][FRAME_COUNT_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_valid_r <= '0;
    end else if (clear_write) begin
      class_valid_r <= '0;
    end else begin
      if (store_write) class_valid_r[commit_class_r] <= 1'b1;
      if (pattern_clear) class_valid_r[pattern_clear_class] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= '0;
      since_r  <= '0;
    end else begin
      if (clear_write) frames_r <= '0;
      else if (frame_add && frames_r != '1) frames_r <= frames_r + 1'b1;
      if (clear_write || derive_start) since_r <= '0;
      else if (frame_add && since_r != '1) since_r <= since_r + 1'b1;
    end
  end

  // derivation: wait for the tables, walk the classes, swap
  assign derive_start = derive_state_r == DERIVE_IDLE &&
      (derive_write || (threshold_r != '0 && since_r >= threshold_r));
  assign derive_grant = i_lock_grant && !derive_hold;
  assign walk_start = derive_state_r == DERIVE_WAIT && derive_grant && commit_state_r == COMMIT_IDLE;

  always_comb begin
    derive_state_nxt = derive_state_r;
    case (derive_state_r)
      DERIVE_IDLE: if (derive_start) derive_state_nxt = DERIVE_WAIT;
      DERIVE_WAIT: if (walk_start) derive_state_nxt = DERIVE_WALK;
      DERIVE_WALK: if (walk_done) derive_state_nxt = DERIVE_SWAP;
      DERIVE_SWAP: derive_state_nxt = DERIVE_IDLE;
      default: derive_state_nxt = DERIVE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) derive_state_r <= DERIVE_IDLE;
    else derive_state_r <= derive_state_nxt;
  end

  ks_cal_derive derive (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (walk_start),
      .i_scale    (scale_r),
      .i_min_count(min_count_r),
      .o_row_read (walk_read),
      .o_row_class(walk_class),
      .i_row      (row),
      .o_wr_valid (derive_wr_valid),
      .o_wr_class (derive_wr_class),
      .o_wr_table (derive_wr_table),
      .o_done     (walk_done),
      .o_busy     (walk_busy)
  );

  // threshold tracking and its moves
  ks_cal_track track (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_write              (csr_write),
      .i_offset             (offset),
      .i_wdata              (i_csr_req.wdata[TRACK_W-1:0]),
      .i_clear              (clear_write),
      .o_known              (track_known),
      .o_rdata              (track_value),
      .i_class              (claim_class_r),
      .i_weighted           (claim_used_r),
      .i_record             (claim_record_r),
      .i_counts             (frame_counts),
      .i_commit_start       (commit_start),
      .i_commit_quiet       (commit_quiet),
      .i_frame_add          (frame_add),
      .o_pattern_use        (pattern_use),
      .o_pattern_clear      (pattern_clear),
      .o_pattern_clear_class(pattern_clear_class),
      .i_derive_idle        (derive_state_r == DERIVE_IDLE),
      .o_derive_hold        (derive_hold),
      .o_lock_req           (move_lock_req),
      .i_lock_grant         (i_lock_grant),
      .o_wr_valid           (move_wr_valid),
      .o_wr_class           (move_wr_class),
      .o_swap_valid         (move_swap_valid),
      .i_swap_pending       (i_swap_pending),
      .o_track_valid        (o_track_valid),
      .o_track_change       (o_track_change)
  );

  // the derivation and a move share the lock, the class writes and the swap request
  assign derive_lock_req = (derive_state_r == DERIVE_WAIT || derive_state_r == DERIVE_WALK) &&
      !derive_hold;
  assign o_lock_req = (derive_lock_req || move_lock_req) && i_rst_n;
  assign o_wr_valid = derive_wr_valid || move_wr_valid;
  assign o_wr_class = move_wr_valid ? move_wr_class : derive_wr_class;
  assign o_wr_table = move_wr_valid ? DEFAULT_TABLE : derive_wr_table;
  assign o_swap_valid = (derive_state_r == DERIVE_SWAP || move_swap_valid) && i_rst_n;
  assign o_irq = derive_state_r == DERIVE_SWAP && i_rst_n;

  // region 0x4, one acknowledge per request
  assign csr_selected = i_csr_req.addr[CSR_ADDR_W-1-:4] == REGION_CALIB;
  assign csr_write = csr_hit && i_csr_req.write;
  assign offset = i_csr_req.addr[11:2];
  assign derive_write = csr_write && offset == REG_CAL_CTRL && i_csr_req.wdata[1];
  assign clear_write = csr_write && offset == REG_CAL_CTRL && i_csr_req.wdata[2];

  always_comb begin
    csr_known = 1'b1;
    csr_value = '0;
    case (offset)
      REG_CAL_CTRL: csr_value[0] = enable_r;
      REG_CAL_MIN_COUNT: csr_value = min_count_r;
      REG_CAL_SCALE: csr_value[SCALE_W-1:0] = scale_r;
      REG_CAL_THRESHOLD: csr_value[SINCE_W-1:0] = threshold_r;
      REG_CAL_STATUS: csr_value = {since_r, 14'd0, claimed_r, derive_state_r != DERIVE_IDLE};
      REG_CAL_COUNT_SELECT: csr_value[CLASS_W+BIN_W-1:0] = select_r;
      REG_CAL_COUNT: ;
      REG_CAL_FRAMES: csr_value = frames_r;
      default: begin
        csr_known = track_known;
        csr_value = track_value;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r    <= 1'b0;
      min_count_r <= MIN_COUNT_RESET;
      scale_r     <= SCALE_RESET;
      threshold_r <= '0;
      select_r    <= '0;
    end else begin
      if (csr_write) begin
        case (offset)
          REG_CAL_CTRL: enable_r <= i_csr_req.wdata[0];
          REG_CAL_MIN_COUNT: min_count_r <= i_csr_req.wdata;
          REG_CAL_SCALE: scale_r <= i_csr_req.wdata[SCALE_W-1:0];
          REG_CAL_THRESHOLD: threshold_r <= i_csr_req.wdata[SINCE_W-1:0];
          REG_CAL_COUNT_SELECT: select_r <= i_csr_req.wdata[CLASS_W+BIN_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // register slave
  ks_csr_slave csr_slave (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_csr_req (i_csr_req),
      .o_csr_rsp (o_csr_rsp),
      .i_selected(csr_selected),
      .i_ready   (!count_pending_r && !count_read_r),
      .o_access  (csr_hit),
      .i_respond ((csr_hit && !count_request) || count_read_r),
      .i_error   (!csr_known),
      .i_rdata   (count_read_r ? row[selected_bin] : csr_value)
  );

  // a CAL_COUNT read waits for the count RAM
  assign count_request = csr_hit && !i_csr_req.write && offset == REG_CAL_COUNT;
  assign selected_bin  = {select_r[CLASS_W+BIN_W-2:CLASS_W], select_r[CLASS_W+BIN_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_pending_r <= 1'b0;
      count_read_r    <= 1'b0;
    end else begin
      if (count_request) count_pending_r <= 1'b1;
      else if (count_read) count_pending_r <= 1'b0;
      count_read_r <= count_read;
    end
  end

`ifndef SYNTHESIS
  a_read_port_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cal_rd_valid |-> i_cal_rd_ready);
  a_reads_while_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cal_rd_valid |-> claimed_r && reading_r);
  a_commit_not_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_write |-> !walk_busy);
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walk_read && commit_read));
  a_writes_under_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid || o_swap_valid |-> i_lock_grant);
  a_claim_released_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid);
  a_clear_stops_commit_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_write && commit_state_r != COMMIT_IDLE |-> !store_write until_with commit_state_r == COMMIT_END);
  a_clear_stops_commit_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_write && commit_state_r != COMMIT_IDLE |=>
      frames_r == '0 && since_r == '0 && class_valid_r == '0 until_with commit_state_r == COMMIT_IDLE);
  a_hold_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold_valid |-> claimed_r && !decided_r && !o_release_valid);
  a_one_table_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(derive_wr_valid && move_wr_valid) && !(derive_state_r == DERIVE_SWAP && move_swap_valid));
  a_walk_not_in_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) derive_hold |-> !walk_busy);
  a_move_clear_outside_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pattern_clear |-> commit_state_r == COMMIT_IDLE && !store_write_r);
  a_store_write_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_write_r |-> commit_write);

  // Each count pairs a decoded column with the soft read of that column and slot: soft reads
  // are queued in issue order and taken off by the data-valid strobe, while the decoded column
  // waits the shared read latency in the count.
  localparam int PAIR_DEPTH = 2 * SOFT_READ_LATENCY;
  localparam int PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);

  typedef struct packed {
    slot_t   slot;
    column_t column;
  } soft_read_t;

  soft_read_t                    pair_queue_r  [       PAIR_DEPTH];
  logic       [PAIR_COUNT_W-1:0] pair_count_r;
  logic                          pair_valid_r  [SOFT_READ_LATENCY];
  soft_read_t                    pair_decoded_r[SOFT_READ_LATENCY];
  soft_read_t                    pair_head;

  assign pair_head = pair_queue_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_count_r <= '0;
      for (int stage = 0; stage < SOFT_READ_LATENCY; stage++) pair_valid_r[stage] <= 1'b0;
    end else begin
      if (i_cal_rd_data_valid) begin
        for (int k = 0; k < PAIR_DEPTH - 1; k++) pair_queue_r[k] <= pair_queue_r[k+1];
      end
      if (o_cal_rd_valid) begin
        pair_queue_r[int'(pair_count_r)-int'(i_cal_rd_data_valid)] <= '{
            slot: o_cal_rd_slot,
            column: o_cal_rd_column
        };
      end
      pair_count_r <= pair_count_r + PAIR_COUNT_W'(o_cal_rd_valid) -
          PAIR_COUNT_W'(i_cal_rd_data_valid);
      pair_valid_r[0] <= read_valid_r && reading_r;
      for (int stage = 1; stage < SOFT_READ_LATENCY; stage++)
      pair_valid_r[stage] <= pair_valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    pair_decoded_r[0] <= '{slot: read_slot_r, column: read_column_r};
    for (int stage = 1; stage < SOFT_READ_LATENCY; stage++)
    pair_decoded_r[stage] <= pair_decoded_r[stage-1];
  end

  a_count_pairs_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cal_rd_data_valid |-> pair_count_r != '0 && pair_valid_r[SOFT_READ_LATENCY-1] &&
      pair_head == pair_decoded_r[SOFT_READ_LATENCY-1]);
  a_count_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_valid_r[SOFT_READ_LATENCY-1] |-> i_cal_rd_data_valid);

  c_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claim_take);
  c_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_write);
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end && !good_r);
  c_derive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid);
  c_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_valid);
  c_derive_waits_for_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) derive_state_r == DERIVE_WAIT && derive_hold);
  c_addition_meets_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_add && derive_hold);
  c_lock_contention :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      derive_state_r == DERIVE_WAIT && !i_lock_grant ##1 derive_state_r == DERIVE_WAIT && i_lock_grant);
`endif

endmodule
