module tb_seq;
  import ks_pkg::*;

  localparam int NUM_TAGS = 32;
  localparam int NUM_SLOTS = 4;
  localparam int FLASH_CREDITS = 32;
  localparam int TIMEOUT = 2000;
  localparam int WATCHDOG = 1_500_000;
  localparam int ENTRIES = 2 * NUM_TAGS;
  localparam int EXPIRY_SLACK = 40;
  localparam int REPORT_WAIT_LIMIT = 1;
  localparam int FILLER_TAG = NUM_TAGS - 1;

  // region 0x3
  localparam logic [15:0] RECIPE_VALID = 16'h3000;
  localparam logic [15:0] RECIPE_SELECT = 16'h3004;
  localparam logic [15:0] RECIPE_DATA = 16'h3008;
  localparam logic [15:0] DIE_UNBLOCK = 16'h3010;
  localparam logic [15:0] FLASH_CREDITS_REG = 16'h3014;
  localparam logic [15:0] LATE_RESPONSES = 16'h3018;
  localparam logic [15:0] TIMEOUTS = 16'h301C;
  localparam logic [15:0] MISCORRECTIONS = 16'h3020;
  localparam logic [15:0] BLOCKED_DIES = 16'h3024;
  localparam logic [15:0] DIE_CLASS0 = 16'h3200;

  typedef enum logic [3:0] {
    BEH_OK,
    BEH_SHORT,
    BEH_LONG,
    BEH_SENSE_FAIL,
    BEH_XFER_FAIL,
    BEH_SENSE_TIMEOUT,
    BEH_XFER_TIMEOUT,
    BEH_BLOCKED,
    BEH_DEAD
  } beh_e;

  typedef enum logic [1:0] {
    DEC_CORRECT,
    DEC_NOCONV,
    DEC_MISCORRECT,
    DEC_HOST_ERROR
  } dec_e;

  typedef struct packed {
    beh_e     beh;
    sweight_t sweight;
    zcount_t  zcount;
  } replica_plan_t;

  typedef struct packed {
    replica_plan_t [1:0] replica;
    dec_e                decode;
    iter_t               iterations;
  } pass_plan_t;

  typedef struct packed {
    job_t             desc;
    pass_plan_t [7:0] pass;
  } job_plan_t;

  typedef struct packed {
    logic [1:0] open;
    logic       decode;
    weight_t    weight_a;
    weight_t    weight_b;
    class_t     class_a;
    class_t     class_b;
    iter_t      budget;
    logic       free;
    logic [1:0] close;
  } pass_expect_t;

  typedef struct {
    int          due;
    logic [23:0] id;
    logic [1:0]  status;
  } response_t;

  // mirror contents from cycle "from" until the next entry
  typedef struct {
    int      from;
    bit      enable;
    offset_t tracked[DIE_CLASSES];
  } mirror_state_t;

  typedef struct {
    int             due;
    ingest_report_t report;
  } report_entry_t;

  typedef struct {
    int           due;
    pass_result_t result;
  } result_entry_t;

  typedef struct {
    int tag;
    int pass;
  } slot_wait_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_seq: watchdog at cycle %0d", cycle);
  end

  // dut
  logic                         job_valid = 1'b0;
  logic                         job_ready;
  job_t                         job = '0;
  logic                         cpl_valid;
  logic                         cpl_ready = 1'b1;
  completion_t                  cpl;
  logic                         freq_valid;
  logic                         freq_ready = 1'b1;
  logic                         freq_kind;
  logic           [       23:0] freq_id;
  logic           [        7:0] freq_channel;
  logic           [        7:0] freq_die;
  logic           [       15:0] freq_block;
  logic           [       15:0] freq_page;
  logic           [       23:0] freq_offsets;
  logic           [       15:0] freq_xfer;
  logic                         fcredit = 1'b0;
  logic                         fresp_valid = 1'b0;
  logic                         fresp_ready;
  logic           [       23:0] fresp_id = '0;
  logic           [        1:0] fresp_status = '0;
  logic                         slot_req_valid;
  logic                         slot_req_ready = 1'b1;
  slot_request_t                slot_req;
  logic                         slot_grant_valid = 1'b0;
  slot_grant_t                  slot_grant = '0;
  logic                         slot_close_valid;
  slot_t                        slot_close_slot;
  logic                         slot_close_replica;
  logic                         slot_free_valid;
  slot_t                        slot_free_slot;
  logic                         report_valid = 1'b0;
  logic                         report_ready;
  ingest_report_t               report = '0;
  logic                         dispatch_valid;
  logic                         dispatch_ready = 1'b1;
  decode_job_t                  dispatch;
  logic                         result_valid = 1'b0;
  logic                         result_ready;
  pass_result_t                 result = '0;
  config_t                      cfg;
  csr_req_t                     csr_req = '0;
  csr_rsp_t                     csr_rsp;
  logic           [RECIPES-1:0] recipe_valid;
  logic                         track_valid = 1'b0;
  track_change_t                track_change = '0;

  ks_seq #(
      .NUM_TAGS     (NUM_TAGS),
      .NUM_SLOTS    (NUM_SLOTS),
      .FLASH_CREDITS(FLASH_CREDITS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_job_valid         (job_valid),
      .o_job_ready         (job_ready),
      .i_job               (job),
      .o_cpl_valid         (cpl_valid),
      .i_cpl_ready         (cpl_ready),
      .o_cpl               (cpl),
      .o_freq_valid        (freq_valid),
      .i_freq_ready        (freq_ready),
      .o_freq_kind         (freq_kind),
      .o_freq_id           (freq_id),
      .o_freq_channel      (freq_channel),
      .o_freq_die          (freq_die),
      .o_freq_block        (freq_block),
      .o_freq_page         (freq_page),
      .o_freq_offsets      (freq_offsets),
      .o_freq_xfer         (freq_xfer),
      .i_fcredit           (fcredit),
      .i_fresp_valid       (fresp_valid),
      .o_fresp_ready       (fresp_ready),
      .i_fresp_id          (fresp_id),
      .i_fresp_status      (fresp_status),
      .o_slot_req_valid    (slot_req_valid),
      .i_slot_req_ready    (slot_req_ready),
      .o_slot_req          (slot_req),
      .i_slot_grant_valid  (slot_grant_valid),
      .i_slot_grant        (slot_grant),
      .o_slot_close_valid  (slot_close_valid),
      .o_slot_close_slot   (slot_close_slot),
      .o_slot_close_replica(slot_close_replica),
      .o_slot_free_valid   (slot_free_valid),
      .o_slot_free_slot    (slot_free_slot),
      .i_report_valid      (report_valid),
      .o_report_ready      (report_ready),
      .i_report            (report),
      .o_dispatch_valid    (dispatch_valid),
      .i_dispatch_ready    (dispatch_ready),
      .o_dispatch          (dispatch),
      .i_result_valid      (result_valid),
      .o_result_ready      (result_ready),
      .i_result            (result),
      .i_config            (cfg),
      .i_track_valid       (track_valid),
      .i_track_change      (track_change),
      .i_csr_req           (csr_req),
      .o_csr_rsp           (csr_rsp),
      .o_recipe_valid      (recipe_valid)
  );

  // The first change pulse that a pass-0 sense still misses comes this many cycles after the
  // cycle its job is accepted, and the sense leaves at o_freq_valid this many cycles after it.
  localparam int PULSE_MISSED_AFTER_ACCEPT = 10;
  localparam int SENSE_AFTER_ACCEPT = 16;

  // random numbers on a fixed seed
  int unsigned rng_state = 32'h5EC0_0001;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'(rnd() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return pick(0, 99) < percent;
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("tb_seq: cycle %0d: %s", cycle, text);
  endfunction

  // register mirror
  class_t              mirror_class                [    DIES];
  logic         [24:0] mirror_recipe               [ RECIPES] [8];
  offset_t             model_tracked               [DIE_CLASSES];
  bit                  model_enable;
  mirror_state_t       mirror_history              [$];
  int                  window_start                [NUM_TAGS];
  int                  window_pass                 [NUM_TAGS];
  int                  last_sense                  [NUM_TAGS];
  bit                  churn = 1'b0;
  bit                  churn_running = 1'b0;
  int                  churn_pulses = 0;
  int                  churn_senses = 0;
  logic         [23:0] expect_offsets              [ ENTRIES];
  int                  sensed_pass                 [ ENTRIES];
  int                  sense_cycle                 [ ENTRIES];
  int                  override_tag = -1;
  logic         [23:0] override_offsets;

  // job model
  job_plan_t           plan                        [NUM_TAGS];
  bit                  busy                        [NUM_TAGS];
  int                  accept_cycle                [NUM_TAGS];
  int                  cpl_cycle                   [NUM_TAGS];
  completion_t         expect_cpl                  [NUM_TAGS];
  logic         [15:0] dont_care                   [NUM_TAGS];
  logic         [ 1:0] dead                        [NUM_TAGS];
  pass_expect_t        expect_pass                 [NUM_TAGS] [8];
  int                  expect_closes               [NUM_TAGS];
  int                  seen_closes                 [NUM_TAGS];
  int                  sense_q                     [ ENTRIES] [$];
  int                  xfer_q                      [ ENTRIES] [$];
  int                  slot_q                      [NUM_TAGS] [$];
  int                  dispatch_q                  [NUM_TAGS] [$];
  int                  jobs_accepted = 0;
  int                  jobs_completed = 0;
  int                  jobs_dropped = 0;
  int                  expected_timeouts = 0;
  int                  expected_late = 0;
  int                  expected_miscorrections = 0;
  int                  records_checked = 0;

  function automatic int replica_index(input int tag, input int replica);
    return 2 * tag + replica;
  endfunction

  function automatic int die_of(input locator_t locator);
    return 8 * int'(locator.channel) + int'(locator.die);
  endfunction

  function automatic int clamp8(input int value);
    return value > 127 ? 127 : value < -128 ? -128 : value;
  endfunction

  // offsets of a sense, from the recipe entry and the tracked offset of the die's class
  function automatic logic [23:0] rule_offsets(input int tag, input int pass, input int replica,
                                               input mirror_state_t state);
    logic [24:0] entry;
    int          tracked;
    int          plane;
    logic [23:0] offsets;
    locator_t    locator;
    locator = replica == 0 ? plan[tag].desc.locator_a : plan[tag].desc.locator_b;
    entry = mirror_recipe[plan[tag].desc.recipe][pass];
    tracked = int'(state.tracked[mirror_class[die_of(locator)]]);
    for (int p = 0; p < 3; p++) begin
      plane = int'($signed(entry[8*p+:8]));
      if (!state.enable) plane = pass == 0 ? 0 : plane;
      else if (pass == 0) plane = tracked;
      else if (entry[24]) plane = clamp8(plane + tracked);
      offsets[8*p+:8] = 8'(plane);
    end
    return offsets;
  endfunction

  // A pass starts after the last sense of the pass before, and its prepare stage comes at least
  // five cycles before its sense leaves, so any mirror contents held in between are allowed.
  function automatic bit offsets_allowed(input int tag, input int pass, input int replica,
                                         input logic [23:0] offsets, output logic [23:0] first);
    int last;
    bit found;
    last = mirror_history.size() - 1;
    found = 1'b0;
    for (int i = last; i >= 0; i--) begin
      if (mirror_history[i].from <= cycle - 5
          && (i == last || mirror_history[i+1].from - 1 >= window_start[tag])) begin
        logic [23:0] allowed;
        allowed = rule_offsets(tag, pass, replica, mirror_history[i]);
        if (!found) first = allowed;
        found = 1'b1;
        if (allowed == offsets) return 1'b1;
      end
      if (i < last && mirror_history[i+1].from - 1 < window_start[tag]) break;
    end
    if (!found) first = 'x;
    return 1'b0;
  endfunction

  function automatic void note_change(input bit enable_change, input int class_id, input int value,
                                     input int from);
    mirror_state_t state;
    if (enable_change) model_enable = value[0];
    else model_tracked[class_id] = offset_t'(value);
    state.from = from;
    state.enable = model_enable;
    state.tracked = model_tracked;
    mirror_history.push_back(state);
  endfunction

  function automatic locator_t locator_of(input int tag, input int replica);
    return replica == 0 ? plan[tag].desc.locator_a : plan[tag].desc.locator_b;
  endfunction

  function automatic bit sensed_ok(input beh_e beh);
    return beh == BEH_OK || beh == BEH_SHORT || beh == BEH_LONG || beh == BEH_XFER_FAIL
        || beh == BEH_XFER_TIMEOUT;
  endfunction

  // odd tags have their corrected frame counted by calibration
  function automatic bit calibrated_of(input int tag);
    return tag % 2 == 1;
  endfunction

  // Expected outcome of a job, written from the classification and status rules.
  function automatic void model_job(input int tag);
    job_plan_t        job_plan;
    logic      [15:0] flags;
    logic      [ 1:0] excluded;
    int               iterations;
    int               sweight    [2];
    int               zcount     [2];
    bit               delivered  [2];
    bit               erased     [2];
    bit               remaining  [2];
    int               weight     [2];
    status_e          status;
    int               last;
    bit               finished;

    job_plan = plan[tag];
    flags = '0;
    excluded = '0;
    iterations = 0;
    status = STATUS_UNCORRECTABLE;
    finished = 1'b0;
    last = 0;
    dont_care[tag] = '0;
    dead[tag] = '0;
    expect_closes[tag] = 0;

    for (int p = 0; p < int'(job_plan.desc.passes) && !finished; p++) begin
      pass_expect_t expect_now;
      expect_now = '0;
      last = p;
      for (int r = 0; r < 2; r++) begin
        beh_e beh;
        beh = job_plan.pass[p].replica[r].beh;
        if (beh == BEH_SENSE_FAIL || beh == BEH_XFER_FAIL) flags[FLAG_SENSE_FAIL_A+r] = 1'b1;
        if (beh == BEH_SENSE_TIMEOUT || beh == BEH_XFER_TIMEOUT) flags[FLAG_TIMEOUT_A+r] = 1'b1;
        if (beh == BEH_SHORT || beh == BEH_LONG) flags[FLAG_PACKET_A+r] = 1'b1;
        if (beh == BEH_BLOCKED) flags[FLAG_BLOCKED_A+r] = 1'b1;
        if (beh == BEH_DEAD) begin
          dont_care[tag][FLAG_TIMEOUT_A+r] = 1'b1;
          dont_care[tag][FLAG_BLOCKED_A+r] = 1'b1;
          dead[tag][r] = 1'b1;
        end
        expect_now.open[r]  = sensed_ok(beh);
        expect_now.close[r] = beh == BEH_XFER_FAIL || beh == BEH_XFER_TIMEOUT;
        if (expect_now.close[r]) expect_closes[tag]++;
        delivered[r] = beh == BEH_OK;
        sweight[r] = delivered[r] ? int'(job_plan.pass[p].replica[r].sweight) : 0;
        zcount[r] = delivered[r] ? int'(job_plan.pass[p].replica[r].zcount) : 0;
      end

      if (expect_now.open == 2'b00) begin
        excluded = 2'b11;
      end else begin
        for (int r = 0; r < 2; r++)
        erased[r] = delivered[r] && zcount[r] <= int'(cfg.erased_threshold);
        if (erased[0] && erased[1]) begin
          flags[FLAG_ERASED_A] = 1'b1;
          flags[FLAG_ERASED_B] = 1'b1;
          excluded = 2'b00;
          expect_now.free = 1'b1;
          status = STATUS_ERASED;
          finished = 1'b1;
        end else begin
          for (int r = 0; r < 2; r++) begin
            if (erased[r]) flags[FLAG_ERASED_A+r] = 1'b1;
            remaining[r] = delivered[r] && !erased[r];
          end
          if (remaining[0] && remaining[1]) begin
            int lower;
            lower = sweight[0] < sweight[1] ? sweight[0] : sweight[1];
            for (int r = 0; r < 2; r++) begin
              int d;
              d = sweight[r] - lower;
              if (d <= int'(cfg.weight_threshold1)) weight[r] = 3;
              else if (d <= int'(cfg.weight_threshold2)) weight[r] = 2;
              else if (d <= int'(cfg.weight_threshold3)) weight[r] = 1;
              else weight[r] = 0;
            end
          end else begin
            for (int r = 0; r < 2; r++) begin
              weight[r] = remaining[r] && sweight[r] <= int'(cfg.garbage_threshold) ? 3 : 0;
            end
          end
          for (int r = 0; r < 2; r++) begin
            if (remaining[r] && weight[r] == 0) flags[FLAG_GARBAGE_A+r] = 1'b1;
          end
          excluded = {weight[1] == 0, weight[0] == 0};
          if (weight[0] == 0 && weight[1] == 0) begin
            expect_now.free = 1'b1;
          end else begin
            expect_now.decode = 1'b1;
            expect_now.weight_a = weight_t'(weight[0]);
            expect_now.weight_b = weight_t'(weight[1]);
            expect_now.class_a = mirror_class[die_of(job_plan.desc.locator_a)];
            expect_now.class_b = mirror_class[die_of(job_plan.desc.locator_b)];
            expect_now.budget = job_plan.desc.budget;
            iterations = int'(job_plan.pass[p].iterations);
            case (job_plan.pass[p].decode)
              DEC_CORRECT: begin
                status   = excluded != 2'b00 ? STATUS_CORRECTED_SINGLE : STATUS_CORRECTED;
                finished = 1'b1;
                flags[FLAG_CALIBRATED] = calibrated_of(tag);
              end
              DEC_HOST_ERROR: begin
                status   = STATUS_HOST_ERROR;
                finished = 1'b1;
                flags[FLAG_CALIBRATED] = calibrated_of(tag);
              end
              DEC_MISCORRECT: flags[FLAG_CRC_FAIL] = 1'b1;
              default: ;
            endcase
          end
        end
      end
      expect_pass[tag][p] = expect_now;
    end

    expect_cpl[tag] = '0;
    expect_cpl[tag].tag = tag_t'(tag);
    expect_cpl[tag].status = status;
    expect_cpl[tag].passes = PASS_W'(last + 1);
    expect_cpl[tag].iterations = 8'(iterations);
    expect_cpl[tag].excluded = excluded;
    expect_cpl[tag].sweight_a = sweight_t'(sweight[0]);
    expect_cpl[tag].sweight_b = sweight_t'(sweight[1]);
    expect_cpl[tag].zcount_a = zcount_t'(zcount[0]);
    expect_cpl[tag].zcount_b = zcount_t'(zcount[1]);
    expect_cpl[tag].flags = flags;

    // requests the flash side will see, pass by pass
    for (int r = 0; r < 2; r++) begin
      sense_q[replica_index(tag, r)].delete();
      xfer_q[replica_index(tag, r)].delete();
    end
    slot_q[tag].delete();
    dispatch_q[tag].delete();
    for (int p = 0; p <= last; p++) begin
      for (int r = 0; r < 2; r++) begin
        beh_e beh;
        beh = job_plan.pass[p].replica[r].beh;
        if (beh != BEH_BLOCKED) sense_q[replica_index(tag, r)].push_back(p);
        if (sensed_ok(beh)) xfer_q[replica_index(tag, r)].push_back(p);
        if (beh == BEH_SENSE_TIMEOUT || beh == BEH_XFER_TIMEOUT) expected_timeouts++;
      end
      if (expect_pass[tag][p].open != 2'b00) slot_q[tag].push_back(p);
      if (expect_pass[tag][p].decode) begin
        dispatch_q[tag].push_back(p);
        if (job_plan.pass[p].decode == DEC_MISCORRECT) expected_miscorrections++;
      end
    end
  endfunction

  // job submission
  job_plan_t            submit_q                     [        $];
  bit                   presenting = 1'b0;
  int                   presented_tag = 0;
  int                   submit_gap = 0;
  int                   max_gap = 8;

  // flash side
  response_t            responses                    [        $];
  report_entry_t        reports                      [        $];
  int                   credit_due                   [        $];
  int                   credits_held = FLASH_CREDITS;
  bit                   credit_hold = 1'b0;
  int                   credits_withheld = 0;
  int                   freq_ready_percent = 100;
  int                   sense_delay_max = 300;
  bit                   flood_responses = 1'b0;
  logic                 fresp_filler = 1'b0;
  bit                   filler_unknown = 1'b0;
  int                   fillers_taken = 0;
  int                   flood_gaps = 0;
  int                   report_wait = 0;
  int                   report_wait_max = 0;
  int                   reports_taken = 0;
  int                   xfer_delay_max = 400;
  bit                   seq_seen                     [ NUM_TAGS];
  logic          [13:0] seq_last                     [ NUM_TAGS];
  int                   die_holder                   [     DIES];
  int                   die_block_issue              [     DIES];
  int                   die_unblocked                [     DIES];
  int                   die_sense_order              [     DIES] [$];
  int                   sense_issue                  [  ENTRIES];
  beh_e                 sense_beh                    [  ENTRIES];
  int                   xfer_issue                   [  ENTRIES];
  logic          [23:0] withheld_id                  [        $];
  int                   withheld_cycle               [        $];
  int                   requests_issued = 0;
  bit                   check_oldest = 1'b0;
  int                   timeout_cycles = TIMEOUT;
  int                   timeout_changed_at = 0;

  // slot side
  slot_wait_t           slot_waiting                 [        $];
  int                   slot_owner                   [NUM_SLOTS];
  int                   slot_pass                    [NUM_SLOTS];
  gen_t                 slot_gen                     [NUM_SLOTS];
  bit                   slot_closed                  [NUM_SLOTS] [2];
  int                   slot_of                      [ NUM_TAGS];
  gen_t                 gen_of                       [ NUM_TAGS];
  int                   slot_release_due             [NUM_SLOTS];
  int                   grant_gap = 0;

  // dispatch side
  result_entry_t        results                      [        $];
  int                   dispatch_ready_percent = 100;
  int                   max_latency_other = 0;
  int                   watch_die = -1;

  task automatic clear_model();
    presenting = 1'b0;
    responses.delete();
    reports.delete();
    credit_due.delete();
    credits_held = FLASH_CREDITS;
    credits_withheld = 0;
    slot_waiting.delete();
    results.delete();
    withheld_id.delete();
    withheld_cycle.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      busy[t] = 1'b0;
      seq_seen[t] = 1'b0;
      slot_q[t].delete();
      dispatch_q[t].delete();
      slot_of[t] = -1;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      sense_q[i].delete();
      xfer_q[i].delete();
    end
    for (int d = 0; d < DIES; d++) begin
      die_holder[d] = -1;
      die_block_issue[d] = -1;
      die_unblocked[d] = -1;
      die_sense_order[d].delete();
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_owner[s] = -1;
      slot_release_due[s] = -1;
      slot_closed[s][0] = 1'b0;
      slot_closed[s][1] = 1'b0;
    end
  endtask

  // handshakes of the cycle that ends at this edge
  task automatic on_job_accept();
    int tag;
    tag = int'(job.tag);
    if (busy[tag]) fail($sformatf("tag %0d accepted while busy", tag));
    busy[tag] = 1'b1;
    accept_cycle[tag] = cycle;
    seen_closes[tag] = 0;
    for (int r = 0; r < 2; r++) sensed_pass[replica_index(tag, r)] = -1;
    window_start[tag] = cycle;
    window_pass[tag] = 0;
    last_sense[tag] = cycle;
    model_job(tag);
    jobs_accepted++;
    presenting = 1'b0;
  endtask

  // The oldest pass still waiting for its dies may not lose a die it needs to a younger pass.
  // Every job of the check has one pass and starts waiting when it is accepted.
  function automatic void check_overtake(input int tag, input int die);
    int oldest;
    oldest = -1;
    for (int k = 0; k < NUM_TAGS; k++) begin
      if (k != tag && busy[k] && sense_issue[replica_index(
              k, 0
          )] < accept_cycle[k] && sense_issue[replica_index(
              k, 1
          )] < accept_cycle[k] && (oldest < 0 || accept_cycle[k] < accept_cycle[oldest])) begin
        oldest = k;
      end
    end
    if (oldest >= 0 && accept_cycle[oldest] < accept_cycle[tag] && (die_of(
            locator_of(oldest, 0)
        ) == die || die_of(
            locator_of(oldest, 1)
        ) == die)) begin
      fail($sformatf("tag %0d took die %0d from the oldest waiting tag %0d", tag, die, oldest));
    end
  endfunction

  task automatic on_flash_request();
    req_id_t  id;
    int       tag;
    int       replica;
    int       index;
    int       die;
    int       pass;
    locator_t locator;
    beh_e     beh;

    id = freq_id;
    tag = int'(id.tag);
    replica = int'(id.replica);
    index = replica_index(tag, replica);
    locator = '{channel: freq_channel, die: freq_die, block: freq_block, page: freq_page};
    die = die_of(locator);
    requests_issued++;

    if (credits_held == 0) fail("request issued without a credit");
    else credits_held--;
    if (credit_hold) credits_withheld++;
    else credit_due.push_back(cycle + pick(1, 30));

    if (freq_kind != logic'(id.kind)) fail("request kind differs from its id");
    if (tag >= NUM_TAGS || !busy[tag]) begin
      fail($sformatf("request for idle tag %0d", tag));
      return;
    end
    if (seq_seen[tag] && id.seq != seq_last[tag] + 1'b1) begin
      fail($sformatf("tag %0d sequence %0d after %0d", tag, id.seq, seq_last[tag]));
    end
    seq_seen[tag] = 1'b1;
    seq_last[tag] = id.seq;
    if (locator != locator_of(tag, replica))
      fail($sformatf("tag %0d replica %0d locator", tag, replica));

    if (id.kind == KIND_SENSE) begin
      if (sense_q[index].size() == 0) begin
        fail($sformatf("unexpected sense tag %0d replica %0d", tag, replica));
        return;
      end
      pass = sense_q[index].pop_front();
      sensed_pass[index] = pass;
      sense_cycle[index] = cycle;
      if (pass != window_pass[tag]) begin
        window_start[tag] = last_sense[tag];
        window_pass[tag] = pass;
      end
      last_sense[tag] = cycle;
      if (churn_running) churn_senses++;
      if (tag == override_tag) begin
        expect_offsets[index] = override_offsets;
      end else if (offsets_allowed(tag, pass, replica, freq_offsets, expect_offsets[index])) begin
        expect_offsets[index] = freq_offsets;
      end else if ($isunknown(expect_offsets[index])) begin
        fail($sformatf("tag %0d pass %0d replica %0d offsets %h with no mirror contents in its window",
                       tag, pass, replica, freq_offsets));
      end
      if (freq_offsets !== expect_offsets[index]) begin
        fail($sformatf("tag %0d pass %0d replica %0d offsets %h expected %h", tag, pass, replica,
                       freq_offsets, expect_offsets[index]));
      end
      if (die_holder[die] != -1)
        fail($sformatf("sense to die %0d held by %0d", die, die_holder[die]));
      if (die_block_issue[die] >= 0 && cycle < die_block_issue[die] + 5 * TIMEOUT
          && die_unblocked[die] < die_block_issue[die]) begin
        fail($sformatf("sense to die %0d blocked since cycle %0d", die, die_block_issue[die]));
      end
      if (check_oldest) check_overtake(tag, die);
      die_block_issue[die] = -1;
      die_holder[die] = index;
      die_sense_order[die].push_back(tag);
      beh = plan[tag].pass[pass].replica[replica].beh;
      sense_issue[index] = cycle;
      sense_beh[index] = beh;
      if (beh == BEH_SENSE_FAIL) begin
        responses.push_back('{due: cycle + pick(5, sense_delay_max), id: id, status: 2'd1});
      end else if (beh == BEH_SENSE_TIMEOUT || beh == BEH_DEAD) begin
        if (beh == BEH_DEAD) expected_timeouts++;
        die_holder[die] = -1;
        die_block_issue[die] = cycle;
        withheld_id.push_back(id);
        withheld_cycle.push_back(cycle);
      end else begin
        responses.push_back('{due: cycle + pick(5, sense_delay_max), id: id, status: 2'd0});
      end
    end else begin
      xfer_id_t xfer;
      xfer = freq_xfer;
      if (xfer_q[index].size() == 0) begin
        fail($sformatf("unexpected transfer tag %0d replica %0d", tag, replica));
        return;
      end
      pass = xfer_q[index].pop_front();
      if (slot_of[tag] < 0 || xfer.slot != slot_t'(slot_of[tag]) || xfer.replica != 1'(replica)
          || xfer.gen != gen_of[tag]) begin
        fail($sformatf("tag %0d transfer id %h", tag, freq_xfer));
      end
      if (freq_offsets != '0) fail("transfer with offsets");
      if (die_holder[die] != index)
        fail($sformatf("transfer from die %0d not held by the job", die));
      beh = plan[tag].pass[pass].replica[replica].beh;
      xfer_issue[index] = cycle;
      case (beh)
        BEH_XFER_FAIL:
        responses.push_back('{due: cycle + pick(5, xfer_delay_max), id: id, status: 2'd1});
        BEH_XFER_TIMEOUT: begin
          die_holder[die] = -1;
          die_block_issue[die] = cycle;
          withheld_id.push_back(id);
          withheld_cycle.push_back(cycle);
        end
        default: begin
          ingest_report_t entry;
          entry.tag = tag_t'(tag);
          entry.slot = xfer.slot;
          entry.replica = xfer.replica;
          entry.gen = xfer.gen;
          entry.status = beh == BEH_SHORT ? PACKET_SHORT : beh == BEH_LONG ? PACKET_LONG : PACKET_OK;
          entry.sweight = plan[tag].pass[pass].replica[replica].sweight;
          entry.zcount = plan[tag].pass[pass].replica[replica].zcount;
          reports.push_back('{due: cycle + pick(20, xfer_delay_max), report: entry});
        end
      endcase
    end
  endtask

  // A request ages from its issue, or from a later change of TIMEOUT, which restarts the tick.
  function automatic bit expiry_in_window(input int issue, output int waited);
    waited = cycle - (issue > timeout_changed_at ? issue : timeout_changed_at);
    return waited >= timeout_cycles && waited <= timeout_cycles + timeout_cycles / 4 + EXPIRY_SLACK;
  endfunction

  task automatic on_slot_request();
    int tag;
    int pass;
    tag = int'(slot_req.tag);
    if (tag >= NUM_TAGS || !busy[tag]) begin
      fail($sformatf("slot request for idle tag %0d", tag));
      return;
    end
    if (slot_q[tag].size() == 0) begin
      fail($sformatf("unexpected slot request tag %0d", tag));
      return;
    end
    pass = slot_q[tag].pop_front();
    if (slot_req.open != expect_pass[tag][pass].open)
      fail($sformatf("tag %0d open %b", tag, slot_req.open));
    if (slot_req.code != plan[tag].desc.code || slot_req.version != plan[tag].desc.version
        || slot_req.locator_a != plan[tag].desc.locator_a
        || slot_req.locator_b != plan[tag].desc.locator_b) begin
      fail($sformatf("tag %0d slot request fields", tag));
    end
    for (int r = 0; r < 2; r++) begin
      int index;
      index = replica_index(tag, r);
      if (plan[tag].pass[pass].replica[r].beh == BEH_SENSE_TIMEOUT) begin
        int waited;
        if (!expiry_in_window(sense_issue[index], waited)) begin
          fail($sformatf("tag %0d sense expired after %0d cycles", tag, waited));
        end
      end
    end
    slot_waiting.push_back('{tag: tag, pass: pass});
  endtask

  task automatic on_slot_close();
    int slot;
    int tag;
    int replica;
    slot = int'(slot_close_slot);
    replica = int'(slot_close_replica);
    tag = slot_owner[slot];
    if (tag < 0) begin
      fail($sformatf("close of free slot %0d", slot));
      return;
    end
    if (!expect_pass[tag][slot_pass[slot]].close[replica] || slot_closed[slot][replica]) begin
      fail($sformatf("unexpected close slot %0d replica %0d", slot, replica));
    end
    slot_closed[slot][replica] = 1'b1;
    seen_closes[tag]++;
    if (plan[tag].pass[slot_pass[slot]].replica[replica].beh == BEH_XFER_TIMEOUT) begin
      int waited;
      if (!expiry_in_window(xfer_issue[replica_index(tag, replica)], waited)) begin
        fail($sformatf("transfer expired after %0d cycles", waited));
      end
    end
  endtask

  task automatic release_slot(input int slot);
    slot_owner[slot] = -1;
    slot_closed[slot][0] = 1'b0;
    slot_closed[slot][1] = 1'b0;
  endtask

  task automatic on_slot_free();
    int slot;
    int tag;
    slot = int'(slot_free_slot);
    tag  = slot_owner[slot];
    if (tag < 0) begin
      fail($sformatf("free of free slot %0d", slot));
      return;
    end
    if (!expect_pass[tag][slot_pass[slot]].free)
      fail($sformatf("unexpected free of slot %0d", slot));
    for (int r = 0; r < 2; r++) begin
      if (expect_pass[tag][slot_pass[slot]].close[r] && !slot_closed[slot][r]) begin
        fail($sformatf("slot %0d freed before its close", slot));
      end
    end
    release_slot(slot);
  endtask

  task automatic on_dispatch();
    int tag;
    int pass;
    pass_expect_t expect_now;
    tag = int'(dispatch.tag);
    if (tag >= NUM_TAGS || !busy[tag] || dispatch_q[tag].size() == 0) begin
      fail($sformatf("unexpected dispatch tag %0d", tag));
      return;
    end
    pass = dispatch_q[tag].pop_front();
    expect_now = expect_pass[tag][pass];
    if (int'(dispatch.slot) != slot_of[tag] || slot_owner[dispatch.slot] != tag) begin
      fail($sformatf("tag %0d dispatched slot %0d", tag, dispatch.slot));
    end
    if (dispatch.weight_a != expect_now.weight_a || dispatch.weight_b != expect_now.weight_b) begin
      fail($sformatf(
           "tag %0d pass %0d weights %0d %0d expected %0d %0d",
           tag,
           pass,
           dispatch.weight_a,
           dispatch.weight_b,
           expect_now.weight_a,
           expect_now.weight_b
           ));
    end
    if (dispatch.class_a != expect_now.class_a || dispatch.class_b != expect_now.class_b) begin
      fail($sformatf("tag %0d classes %0d %0d", tag, dispatch.class_a, dispatch.class_b));
    end
    if (dispatch.budget != expect_now.budget)
      fail($sformatf("tag %0d budget %0d", tag, dispatch.budget));
    for (int r = 0; r < 2; r++) begin
      sense_record_t record;
      logic [23:0] offsets;
      record = r == 0 ? dispatch.record_a : dispatch.record_b;
      offsets = expect_offsets[replica_index(tag, r)];
      if (sensed_pass[replica_index(tag, r)] == pass && (record.hard != offsets[23:16]
          || record.level != (offsets[23:16] == offsets[15:8] && offsets[23:16] == offsets[7:0])))
      begin
        fail($sformatf("tag %0d pass %0d replica %0d record %h for offsets %h", tag, pass, r,
                       record, offsets));
      end
    end
    records_checked++;
    if (dispatch.code != plan[tag].desc.code || dispatch.version != plan[tag].desc.version
        || dispatch.dest != plan[tag].desc.dest) begin
      fail($sformatf("tag %0d dispatch fields", tag));
    end
    for (int r = 0; r < 2; r++) begin
      if (expect_now.close[r] && !slot_closed[dispatch.slot][r]) fail("dispatch before close");
    end
    slot_release_due[dispatch.slot] = cycle + pick(5, 60);
    begin
      pass_result_t entry;
      dec_e decode;
      decode = plan[tag].pass[pass].decode;
      entry.tag = tag_t'(tag);
      entry.converged = decode == DEC_CORRECT || decode == DEC_MISCORRECT;
      entry.crc_ok = decode == DEC_CORRECT;
      entry.host_error = decode == DEC_HOST_ERROR;
      entry.iterations = plan[tag].pass[pass].iterations;
      entry.calibrated = (decode == DEC_CORRECT || decode == DEC_HOST_ERROR) && calibrated_of(tag);
      results.push_back('{due: cycle + pick(20, 300), result: entry});
    end
  endtask

  task automatic on_completion();
    int tag;
    logic [15:0] mask;
    tag = int'(cpl.tag);
    if (tag >= NUM_TAGS || !busy[tag]) begin
      fail($sformatf("completion for idle tag %0d", tag));
      return;
    end
    mask = ~dont_care[tag];
    if (cpl.status != expect_cpl[tag].status || cpl.passes != expect_cpl[tag].passes
        || cpl.iterations != expect_cpl[tag].iterations
        || cpl.excluded != expect_cpl[tag].excluded
        || cpl.sweight_a != expect_cpl[tag].sweight_a || cpl.sweight_b != expect_cpl[tag].sweight_b
        || cpl.zcount_a != expect_cpl[tag].zcount_a || cpl.zcount_b != expect_cpl[tag].zcount_b
        || (cpl.flags & mask) != (expect_cpl[tag].flags & mask)) begin
      fail($sformatf("tag %0d completion %p expected %p", tag, cpl, expect_cpl[tag]));
    end
    for (int r = 0; r < 2; r++) begin
      if (dead[tag][r] && !cpl.flags[FLAG_TIMEOUT_A+r] && !cpl.flags[FLAG_BLOCKED_A+r]) begin
        fail($sformatf("tag %0d dead replica %0d without timeout or block", tag, r));
      end
    end
    if (seen_closes[tag] != expect_closes[tag]) begin
      fail($sformatf(
           "tag %0d saw %0d closes, expected %0d", tag, seen_closes[tag], expect_closes[tag]));
    end
    for (int r = 0; r < 2; r++) begin
      int index;
      index = replica_index(tag, r);
      if (dead[tag][r]) sense_q[index].delete();
      if (sense_q[index].size() != 0 || xfer_q[index].size() != 0) begin
        fail($sformatf("tag %0d replica %0d requests missing at completion", tag, r));
      end
    end
    if (slot_q[tag].size() != 0 || dispatch_q[tag].size() != 0) begin
      fail($sformatf("tag %0d slot requests or dispatches missing", tag));
    end
    if (watch_die >= 0 && die_of(
            plan[tag].desc.locator_a
        ) != watch_die && die_of(
            plan[tag].desc.locator_b
        ) != watch_die) begin
      if (cycle - accept_cycle[tag] > max_latency_other)
        max_latency_other = cycle - accept_cycle[tag];
    end
    cpl_cycle[tag] = cycle;
    busy[tag] = 1'b0;
    jobs_completed++;
  endtask

  // one process drives every stub, so the models never race each other
  always @(posedge clk) begin
    if (!rst_n) begin
      if (job_ready || cpl_valid || freq_valid || fresp_ready || slot_req_valid || report_ready
          || dispatch_valid || result_ready || csr_rsp.ack || slot_close_valid || slot_free_valid) begin
        fail("handshake signal high in reset");
      end
      report_wait = 0;
    end else begin
      if (job_valid && job_ready) on_job_accept();
      if (freq_valid && freq_ready) on_flash_request();
      if (flood_responses && !fresp_valid) flood_gaps++;
      if (fresp_valid && fresp_ready && fresp_filler) begin
        expected_late++;
        fillers_taken++;
      end
      if (fresp_valid && fresp_ready) begin
        req_id_t id;
        id = fresp_id;
        if (id.tag < 8'(NUM_TAGS) && fresp_status != 2'd0) begin
          int d;
          d = die_of(locator_of(int'(id.tag), int'(id.replica)));
          if (die_holder[d] == replica_index(int'(id.tag), int'(id.replica))) die_holder[d] = -1;
        end
      end
      if (report_valid && !report_ready) begin
        report_wait++;
        if (report_wait > REPORT_WAIT_LIMIT)
          fail($sformatf("packet end of tag %0d held %0d cycles", report.tag, report_wait));
      end
      if (report_valid && report_ready) begin
        int d;
        if (report_wait > report_wait_max) report_wait_max = report_wait;
        reports_taken++;
        report_wait = 0;
        d = die_of(locator_of(int'(report.tag), int'(report.replica)));
        if (die_holder[d] == replica_index(int'(report.tag), int'(report.replica)))
          die_holder[d] = -1;
        reports.pop_front();
      end
      if (slot_req_valid && slot_req_ready) on_slot_request();
      if (slot_close_valid) on_slot_close();
      if (dispatch_valid && dispatch_ready) on_dispatch();
      if (slot_free_valid) on_slot_free();
      if (result_valid && result_ready) results.pop_front();
      if (cpl_valid && cpl_ready) on_completion();
      if (cpl_valid && !cpl_ready) fail("completion held");
    end

    // next inputs
    fcredit <= 1'b0;
    slot_grant_valid <= 1'b0;
    if (fresp_ready) fresp_valid <= 1'b0;
    if (rst_n) begin
      // jobs
      if (!presenting && submit_q.size() != 0) begin
        if (submit_gap > 0) begin
          submit_gap--;
        end else if (!busy[int'(submit_q[0].desc.tag)]) begin
          job_plan_t next_job;
          next_job = submit_q.pop_front();
          presented_tag = int'(next_job.desc.tag);
          plan[presented_tag] = next_job;
          presenting = 1'b1;
          submit_gap = pick(0, max_gap);
        end
      end
      job_valid <= presenting;
      job <= presenting ? plan[presented_tag].desc : '0;

      // credits
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        void'(credit_due.pop_front());
        fcredit <= 1'b1;
        credits_held++;
      end

      // responses in due order, one a cycle, each held until it is taken
      if (!fresp_valid || fresp_ready) begin
        int best;
        best = -1;
        for (int i = 0; i < responses.size(); i++) begin
          if (responses[i].due <= cycle && (best < 0 || responses[i].due < responses[best].due))
            best = i;
        end
        fresp_filler <= 1'b0;
        if (best >= 0) begin
          fresp_valid <= 1'b1;
          fresp_id <= responses[best].id;
          fresp_status <= responses[best].status;
          responses.delete(best);
        end else if (flood_responses) begin
          fresp_valid <= 1'b1;
          fresp_id <= filler_id();
          fresp_status <= 2'(pick(0, 3));
          fresp_filler <= 1'b1;
        end
      end

      // packet ends
      if (reports.size() != 0 && reports[0].due <= cycle) begin
        report_valid <= 1'b1;
        report <= reports[0].report;
      end else begin
        report_valid <= 1'b0;
      end

      // slot grants
      if (grant_gap > 0) grant_gap--;
      else if (slot_waiting.size() != 0) begin
        int free_slot;
        free_slot = -1;
        for (int s = NUM_SLOTS - 1; s >= 0; s--) if (slot_owner[s] < 0) free_slot = s;
        if (free_slot >= 0) begin
          slot_wait_t waiting;
          waiting = slot_waiting.pop_front();
          slot_gen[free_slot] = slot_gen[free_slot] + 1'b1;
          slot_owner[free_slot] = waiting.tag;
          slot_pass[free_slot] = waiting.pass;
          slot_of[waiting.tag] = free_slot;
          gen_of[waiting.tag] = slot_gen[free_slot];
          slot_grant_valid <= 1'b1;
          slot_grant <= '{
              tag: tag_t'(waiting.tag),
              slot: slot_t'(free_slot),
              gen: slot_gen[free_slot]
          };
          grant_gap = pick(0, 20);
        end
      end

      // loads end and release their slots
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_release_due[s] >= 0 && slot_release_due[s] <= cycle) begin
          slot_release_due[s] = -1;
          release_slot(s);
        end
      end

      // pass results
      if (results.size() != 0 && results[0].due <= cycle) begin
        result_valid <= 1'b1;
        result <= results[0].result;
      end else begin
        result_valid <= 1'b0;
      end

      freq_ready <= chance(freq_ready_percent);
      dispatch_ready <= chance(dispatch_ready_percent);
    end else begin
      job_valid <= 1'b0;
      report_valid <= 1'b0;
      result_valid <= 1'b0;
      fresp_valid <= 1'b0;
      fresp_filler <= 1'b0;
    end
  end

  // register access from the test sequence, away from the sampling edge
  task automatic csr_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    csr_req.valid = 1'b1;
    csr_req.write = write;
    csr_req.addr  = addr;
    csr_req.wdata = data;
    do @(negedge clk); while (!csr_rsp.ack);
    rdata = csr_rsp.rdata;
    error = csr_rsp.error;
    @(negedge clk);
    csr_req = '0;
  endtask

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    csr_access(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("write of %h answered with an error", addr));
  endtask

  task automatic csr_read(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    csr_access(1'b0, addr, '0, data, error);
    if (error) fail($sformatf("read of %h answered with an error", addr));
  endtask

  task automatic csr_expect(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    csr_read(addr, data);
    if (data != value) fail($sformatf("%s reads %0d, expected %0d", what, data, value));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int start;
    bit idle;
    start = cycle;
    do begin
      @(negedge clk);
      idle = submit_q.size() == 0 && !presenting;
      for (int t = 0; t < NUM_TAGS; t++) if (busy[t]) idle = 1'b0;
      if (cycle - start > limit) begin
        fail("jobs did not complete in time");
        for (int t = 0; t < NUM_TAGS; t++) if (busy[t]) $display("tb_seq: tag %0d still busy", t);
        return;
      end
    end while (!idle);
  endtask

  // plans
  function automatic locator_t make_locator(input int channel, input int die);
    locator_t locator;
    locator.channel = 8'(channel);
    locator.die = 8'(die);
    locator.block = 16'(pick(0, 65535));
    locator.page = 16'(pick(0, 65535));
    return locator;
  endfunction

  function automatic replica_plan_t good_replica(input int sweight);
    replica_plan_t replica;
    replica.beh = BEH_OK;
    replica.sweight = sweight_t'(sweight);
    replica.zcount = zcount_t'(pick(1000, 30000));
    return replica;
  endfunction

  function automatic job_plan_t base_plan(input int tag, input int die_a, input int die_b);
    job_plan_t job_plan;
    job_plan = '0;
    if (die_a < 0 || die_a >= DIES || die_b < 0 || die_b >= DIES || die_a / 8 == die_b / 8) begin
      $fatal(1, "tb_seq: bad plan dies %0d and %0d", die_a, die_b);
    end
    job_plan.desc.tag = tag_t'(tag);
    job_plan.desc.code = code_id_t'(pick(0, 3));
    job_plan.desc.version = version_t'(pick(0, 1));
    job_plan.desc.locator_a = make_locator(die_a / 8, die_a % 8);
    job_plan.desc.locator_b = make_locator(die_b / 8, die_b % 8);
    job_plan.desc.recipe = 4'(pick(0, 15));
    job_plan.desc.passes = 4'd1;
    job_plan.desc.budget = iter_t'(pick(1, 63));
    job_plan.desc.dest = {32'(rnd()), 27'(rnd()), 5'd0};
    for (int p = 0; p < 8; p++) begin
      job_plan.pass[p].replica[0] = good_replica(pick(100, 400));
      job_plan.pass[p].replica[1] =
          good_replica(int'(job_plan.pass[p].replica[0].sweight) + pick(-40, 40));
      job_plan.pass[p].decode = DEC_CORRECT;
      job_plan.pass[p].iterations = iter_t'(pick(1, 40));
    end
    return job_plan;
  endfunction

  function automatic replica_plan_t random_replica();
    replica_plan_t replica;
    int roll;
    replica = good_replica(pick(100, 500));
    roll = pick(0, 99);
    if (roll < 5) replica.beh = BEH_SHORT;
    else if (roll < 10) replica.beh = BEH_LONG;
    else if (roll < 15) replica.beh = BEH_SENSE_FAIL;
    else if (roll < 20) replica.beh = BEH_XFER_FAIL;
    else if (roll < 26) replica.zcount = zcount_t'(pick(0, 400));
    else if (roll < 32) replica.sweight = sweight_t'(pick(1800, 2200));
    else if (roll < 40) replica.sweight = sweight_t'(pick(500, 900));
    return replica;
  endfunction

  function automatic job_plan_t random_plan(input int tag, input int dies_used, input int channels);
    job_plan_t job_plan;
    int channel_a;
    int channel_b;
    channel_a = pick(0, channels - 1);
    channel_b = (channel_a + pick(1, channels - 1)) % channels;
    job_plan = base_plan(tag, 8 * channel_a + pick(0, dies_used - 1),
                         8 * channel_b + pick(0, dies_used - 1));
    job_plan.desc.passes = 4'(chance(50) ? 1 : pick(1, 8));
    for (int p = 0; p < 8; p++) begin
      int roll;
      job_plan.pass[p].replica[0] = random_replica();
      job_plan.pass[p].replica[1] = random_replica();
      roll = pick(0, 99);
      job_plan.pass[p].decode = roll < 45 ? DEC_CORRECT : roll < 80 ? DEC_NOCONV
          : roll < 95 ? DEC_MISCORRECT : DEC_HOST_ERROR;
    end
    return job_plan;
  endfunction

  // A filler alternates between an unknown tag and a tag with no request outstanding, so both
  // kinds of dropped response meet in back-to-back cycles.
  function automatic logic [23:0] filler_id();
    logic [7:0] tag;
    filler_unknown = !filler_unknown;
    tag = filler_unknown ? 8'(pick(NUM_TAGS, 255)) : 8'(FILLER_TAG);
    return {tag, 1'(pick(0, 1)), 1'(pick(0, 1)), 14'(pick(0, 16383))};
  endfunction

  function automatic int free_tag();
    bit taken[NUM_TAGS];
    for (int t = 0; t < NUM_TAGS; t++) taken[t] = busy[t];
    for (int i = 0; i < submit_q.size(); i++) taken[int'(submit_q[i].desc.tag)] = 1'b1;
    if (presenting) taken[presented_tag] = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) if (!taken[t]) return t;
    return -1;
  endfunction

  task automatic submit(input job_plan_t job_plan);
    submit_q.push_back(job_plan);
  endtask

  // test sequence
  initial begin
    cfg = '0;
    cfg.timeout = 32'(TIMEOUT);
    cfg.erased_threshold = 16'd368;
    cfg.garbage_threshold = 13'd1900;
    cfg.weight_threshold1 = 13'd96;
    cfg.weight_threshold2 = 13'd160;
    cfg.weight_threshold3 = 13'd256;
    for (int s = 0; s < NUM_SLOTS; s++) slot_gen[s] = gen_t'(pick(0, 2047));
    clear_model();
    for (int d = 0; d < DIES; d++) mirror_class[d] = '0;
    for (int r = 0; r < RECIPES; r++) for (int p = 0; p < 8; p++) mirror_recipe[r][p] = '0;
    clear_tracking();

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;

    run_registers();
    run_single_job();
    run_job_budget();
    run_mirror_lag();
    run_issue_window(1'b0);
    run_issue_window(1'b1);
    run_tracked_offsets();
    run_classification();
    run_pass_bound();
    run_timeouts();
    run_timeout_write();
    run_late_response();
    run_expiry_race();
    run_dead_die();
    run_die_contention();
    run_credits();
    run_response_flood();
    randomize_tracking(1'b1);
    run_random(1, 200, 16);
    randomize_tracking(1'b0);
    run_random(3, 150, 3);
    run_reset_mid_traffic();
    randomize_tracking(1'b1);
    churn = 1'b1;
    fork
      churn_tracking();
    join_none
    run_random(2, 150, 16);
    churn = 1'b0;
    wait (!churn_running);
    $display("tb_seq: %0d change pulses during random traffic, %0d senses beside them",
             churn_pulses, churn_senses);
    if (churn_pulses == 0 || churn_senses == 0) fail("no change pulse met random traffic");

    wait_cycles(20);
    csr_expect(TIMEOUTS, 32'(expected_timeouts), "TIMEOUTS");
    csr_expect(LATE_RESPONSES, 32'(expected_late), "LATE_RESPONSES");
    csr_expect(MISCORRECTIONS, 32'(expected_miscorrections), "MISCORRECTIONS");
    if (jobs_completed + jobs_dropped != jobs_accepted) fail("jobs lost");
    $display("tb_seq: %0d jobs accepted, %0d completed, %0d dropped by reset, %0d flash requests",
             jobs_accepted, jobs_completed, jobs_dropped, requests_issued);
    $display("tb_seq: %0d dispatched sense records checked", records_checked);
    if (records_checked == 0) fail("no sense record checked");
    if (errors == 0) $display("PASS tb_seq");
    else $display("FAIL tb_seq %0d errors", errors);
    $finish;
  end

  // registers and their reset values
  task automatic run_registers();
    logic [31:0] data;
    logic [31:0] value;
    bit error;

    csr_expect(RECIPE_VALID, 32'h1, "RECIPE_VALID after reset");
    if (recipe_valid != 16'h1) fail("recipe valid port after reset");
    csr_expect(FLASH_CREDITS_REG, 32'(FLASH_CREDITS), "FLASH_CREDITS after reset");
    csr_expect(LATE_RESPONSES, 32'(expected_late), "LATE_RESPONSES after reset");
    csr_expect(TIMEOUTS, 32'(expected_timeouts), "TIMEOUTS after reset");
    csr_expect(MISCORRECTIONS, 32'(expected_miscorrections), "MISCORRECTIONS after reset");
    csr_expect(BLOCKED_DIES, 0, "BLOCKED_DIES after reset");
    csr_expect(DIE_CLASS0 + 16'd20, 0, "DIE_CLASS5 after reset");
    csr_expect(RECIPE_DATA, 0, "RECIPE_DATA after reset");

    csr_write(RECIPE_VALID, 32'hFFFF_FFFF);
    csr_expect(RECIPE_VALID, 32'hFFFF, "RECIPE_VALID");
    wait_cycles(1);
    if (recipe_valid != 16'hFFFF) fail("recipe valid port");

    for (int r = 0; r < RECIPES; r++) begin
      for (int p = 1; p < 8; p++) begin
        value = 32'(rnd()) & 32'h01FF_FFFF;
        csr_write(RECIPE_SELECT, 32'(p << 4 | r));
        csr_write(RECIPE_DATA, value | 32'hFE00_0000);
        mirror_recipe[r][p] = value[24:0];
      end
    end
    csr_write(RECIPE_SELECT, 32'(3 << 4 | 11));
    csr_expect(RECIPE_SELECT, 32'(3 << 4 | 11), "RECIPE_SELECT");
    csr_expect(RECIPE_DATA, 32'(mirror_recipe[11][3]), "RECIPE_DATA 11/3");
    csr_write(RECIPE_SELECT, 32'(7 << 4 | 0));
    csr_expect(RECIPE_DATA, 32'(mirror_recipe[0][7]), "RECIPE_DATA 0/7");

    // the relative bit reads back on its own and beside offsets
    csr_write(RECIPE_SELECT, 32'(2 << 4 | 5));
    csr_write(RECIPE_DATA, 32'h0100_0000);
    csr_expect(RECIPE_DATA, 32'h0100_0000, "RECIPE_DATA 5/2 relative alone");
    csr_write(RECIPE_DATA, 32'hFF80_7F01);
    csr_expect(RECIPE_DATA, 32'h0180_7F01, "RECIPE_DATA 5/2 relative");
    csr_write(RECIPE_DATA, 32'hFE80_7F01);
    csr_expect(RECIPE_DATA, 32'h0080_7F01, "RECIPE_DATA 5/2 absolute");
    mirror_recipe[5][2] = 25'h080_7F01;
    csr_write(RECIPE_SELECT, 32'(6 << 4 | 9));
    csr_expect(RECIPE_DATA, 32'(mirror_recipe[9][6]), "RECIPE_DATA 9/6");

    for (int d = 0; d < DIES; d++) begin
      mirror_class[d] = class_t'(pick(0, 31));
      csr_write(DIE_CLASS0 + 16'(4 * d), 32'(mirror_class[d]) | 32'hFFFF_FFE0);
    end
    csr_expect(DIE_CLASS0 + 16'(4 * 77), 32'(mirror_class[77]), "DIE_CLASS77");
    csr_expect(DIE_CLASS0 + 16'(4 * 127), 32'(mirror_class[127]), "DIE_CLASS127");

    // address bits 1:0 are ignored
    csr_write(RECIPE_VALID + 16'd1, 32'h0000_00F3);
    csr_expect(RECIPE_VALID + 16'd1, 32'hF3, "RECIPE_VALID at 0x3001");
    csr_expect(RECIPE_VALID + 16'd3, 32'hF3, "RECIPE_VALID at 0x3003");
    csr_expect(RECIPE_VALID, 32'hF3, "RECIPE_VALID after a write to 0x3001");
    csr_write(RECIPE_VALID + 16'd2, 32'hFFFF_FFFF);
    csr_expect(RECIPE_VALID, 32'hFFFF, "RECIPE_VALID after a write to 0x3002");
    csr_write(RECIPE_SELECT + 16'd3, 32'(4 << 4 | 14));
    csr_expect(RECIPE_SELECT + 16'd2, 32'(4 << 4 | 14), "RECIPE_SELECT at 0x3006");
    value = 32'h0155_A5C3;
    csr_write(RECIPE_DATA + 16'd2, value);
    mirror_recipe[14][4] = value[24:0];
    csr_expect(RECIPE_DATA + 16'd1, value, "RECIPE_DATA 14/4 at 0x3009");
    csr_expect(RECIPE_DATA, value, "RECIPE_DATA 14/4");
    mirror_class[77] = class_t'(mirror_class[77] + 1);
    csr_write(DIE_CLASS0 + 16'(4 * 77 + 3), 32'(mirror_class[77]));
    csr_expect(DIE_CLASS0 + 16'(4 * 77 + 1), 32'(mirror_class[77]), "DIE_CLASS77 at bit 0 set");
    csr_expect(FLASH_CREDITS_REG + 16'd2, 32'(FLASH_CREDITS), "FLASH_CREDITS at 0x3016");
    csr_expect(BLOCKED_DIES + 16'd3, 0, "BLOCKED_DIES at 0x3027");
    csr_access(1'b0, 16'h3029, '0, data, error);
    if (!error || data != 0) fail("read of an undefined address with bit 0 set");

    // read-only and write-only registers
    csr_write(FLASH_CREDITS_REG, 32'd5);
    csr_expect(FLASH_CREDITS_REG, 32'(FLASH_CREDITS), "FLASH_CREDITS after a write");
    csr_write(DIE_UNBLOCK, 32'd9);
    csr_expect(DIE_UNBLOCK, 0, "DIE_UNBLOCK read");

    // undefined addresses
    csr_access(1'b0, 16'h3100, '0, data, error);
    if (!error || data != 0) fail("read of an undefined address");
    csr_access(1'b1, 16'h3028, 32'h1, data, error);
    if (!error) fail("write of an undefined address");
  endtask

  task automatic run_single_job();
    job_plan_t job_plan;
    job_plan = base_plan(3, 8 * 2 + 1, 8 * 9 + 4);
    job_plan.desc.budget = 6'd12;
    job_plan.pass[0].replica[0] = good_replica(300);
    job_plan.pass[0].replica[1] = good_replica(330);
    job_plan.pass[0].iterations = 6'd7;
    submit(job_plan);
    wait_idle(20000);
    if (jobs_completed != 1) fail("single job did not complete");
  endtask

  // budgets above the reset ITER_MAX, kept on both passes
  task automatic run_job_budget();
    job_plan_t job_plan;
    int        budgets  [3] = '{1, 40, 63};
    for (int i = 0; i < 3; i++) begin
      job_plan = base_plan(24 + i, 8 * i + 3, 8 * (12 + i) + 3);
      job_plan.desc.budget = iter_t'(budgets[i]);
      job_plan.desc.passes = 4'd2;
      job_plan.pass[0].decode = DEC_NOCONV;
      submit(job_plan);
    end
    wait_idle(40000);
  endtask

  // classification cases, each on dies of its own
  task automatic classify_case(input int tag, input replica_plan_t a, input replica_plan_t b,
                               input int passes);
    job_plan_t job_plan;
    job_plan = base_plan(tag, 8 * (tag % 8) + tag / 8, 8 * (8 + tag % 8) + tag / 8);
    job_plan.desc.passes = 4'(passes);
    job_plan.pass[0].replica[0] = a;
    job_plan.pass[0].replica[1] = b;
    submit(job_plan);
  endtask

  function automatic replica_plan_t replica_with(input beh_e beh, input int sweight,
                                                 input int zcount);
    replica_plan_t replica;
    replica.beh = beh;
    replica.sweight = sweight_t'(sweight);
    replica.zcount = zcount_t'(zcount);
    return replica;
  endfunction

  task automatic run_classification();
    job_plan_t job_plan;

    // both erased, one erased, erased at the threshold and just above it
    classify_case(0, replica_with(BEH_OK, 3000, 10), replica_with(BEH_OK, 3100, 368), 1);
    classify_case(1, replica_with(BEH_OK, 3000, 100), replica_with(BEH_OK, 300, 9000), 1);
    classify_case(2, replica_with(BEH_OK, 250, 369), replica_with(BEH_OK, 260, 368), 1);
    // a garbage lone replica, and a lone one at the garbage threshold
    classify_case(3, replica_with(BEH_SENSE_FAIL, 0, 0), replica_with(BEH_OK, 1901, 9000), 1);
    classify_case(4, replica_with(BEH_OK, 1900, 9000), replica_with(BEH_SENSE_FAIL, 0, 0), 1);
    // a misdirected second replica is excluded by the difference rule
    classify_case(5, replica_with(BEH_OK, 300, 9000), replica_with(BEH_OK, 2050, 9000), 1);
    // two noisy copies near the weight of random data keep both
    classify_case(6, replica_with(BEH_OK, 1950, 9000), replica_with(BEH_OK, 2010, 9000), 1);
    // each weight step of the difference rule
    classify_case(7, replica_with(BEH_OK, 400, 9000), replica_with(BEH_OK, 496, 9000), 1);
    classify_case(8, replica_with(BEH_OK, 497, 9000), replica_with(BEH_OK, 400, 9000), 1);
    classify_case(9, replica_with(BEH_OK, 400, 9000), replica_with(BEH_OK, 560, 9000), 1);
    classify_case(10, replica_with(BEH_OK, 561, 9000), replica_with(BEH_OK, 400, 9000), 1);
    classify_case(11, replica_with(BEH_OK, 400, 9000), replica_with(BEH_OK, 656, 9000), 1);
    classify_case(12, replica_with(BEH_OK, 400, 9000), replica_with(BEH_OK, 657, 9000), 1);
    // a short or long packet never becomes the lower replica of the difference rule
    classify_case(13, replica_with(BEH_SHORT, 0, 50), replica_with(BEH_OK, 500, 9000), 1);
    classify_case(14, replica_with(BEH_OK, 700, 9000), replica_with(BEH_LONG, 3, 9000), 1);
    // failed transfer, both senses failed, host error, miscorrection
    classify_case(15, replica_with(BEH_XFER_FAIL, 0, 0), replica_with(BEH_OK, 300, 9000), 1);
    classify_case(16, replica_with(BEH_SENSE_FAIL, 0, 0), replica_with(BEH_SENSE_FAIL, 0, 0), 1);
    classify_case(17, replica_with(BEH_OK, 300, 9000), replica_with(BEH_OK, 310, 9000), 1);
    plan_decode_of_queued(17, DEC_HOST_ERROR);
    classify_case(18, replica_with(BEH_OK, 300, 9000), replica_with(BEH_OK, 310, 9000), 1);
    plan_decode_of_queued(18, DEC_MISCORRECT);
    // all failed transfers free the slot without a decode
    classify_case(19, replica_with(BEH_XFER_FAIL, 0, 0), replica_with(BEH_SHORT, 0, 0), 1);
    wait_idle(40000);

    // erased plus timeout: neither erased job nor decode, the next pass finds B's die blocked
    job_plan = base_plan(20, 8 * 3 + 6, 8 * 12 + 6);
    job_plan.desc.passes = 4'd2;
    job_plan.pass[0].replica[0] = replica_with(BEH_OK, 2500, 40);
    job_plan.pass[0].replica[1] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    job_plan.pass[1].replica[0] = good_replica(350);
    job_plan.pass[1].replica[1] = replica_with(BEH_BLOCKED, 0, 0);
    submit(job_plan);
    job_plan = base_plan(21, 8 * 4 + 6, 8 * 13 + 6);
    job_plan.pass[0].replica[0] = replica_with(BEH_OK, 2500, 40);
    job_plan.pass[0].replica[1] = replica_with(BEH_XFER_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_idle(40000);
    wait_cycles(6 * TIMEOUT);
  endtask

  task automatic plan_decode_of_queued(input int tag, input dec_e decode);
    for (int i = 0; i < submit_q.size(); i++) begin
      if (int'(submit_q[i].desc.tag) == tag) submit_q[i].pass[0].decode = decode;
    end
  endtask

  // every pass fails, the job stops at its pass count with each pass's offsets
  task automatic run_pass_bound();
    job_plan_t job_plan;
    for (int passes = 1; passes <= 8; passes++) begin
      job_plan = base_plan(passes, 8 * (passes - 1) + 2, 8 * (passes + 7) + 2);
      job_plan.desc.passes = 4'(passes);
      for (int p = 0; p < 8; p++) job_plan.pass[p].decode = p == 2 ? DEC_MISCORRECT : DEC_NOCONV;
      submit(job_plan);
    end
    // the last allowed pass corrects, and a pass with both senses failed in between
    job_plan = base_plan(10, 8 * 0 + 3, 8 * 15 + 3);
    job_plan.desc.passes = 4'd8;
    for (int p = 0; p < 7; p++) job_plan.pass[p].decode = DEC_NOCONV;
    job_plan.pass[4].replica[0] = replica_with(BEH_SENSE_FAIL, 0, 0);
    job_plan.pass[4].replica[1] = replica_with(BEH_SENSE_FAIL, 0, 0);
    submit(job_plan);
    wait_idle(100000);
  endtask

  task automatic wait_issued(input int tag, input int replica, input int after);
    int index;
    index = replica_index(tag, replica);
    do @(negedge clk); while (sense_issue[index] < after);
  endtask

  task automatic run_timeouts();
    job_plan_t job_plan;
    int start;
    int issue;
    int die_x;
    int die_y;

    die_x = 8 * 5 + 5;
    die_y = 8 * 11 + 5;

    // a sense that never answers blocks its die for five timeouts
    start = cycle;
    job_plan = base_plan(4, die_x, 8 * 14 + 5);
    job_plan.pass[0].replica[0] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_issued(4, 0, start);
    issue = sense_issue[replica_index(4, 0)];
    wait_cycles(TIMEOUT + TIMEOUT / 4 + EXPIRY_SLACK);
    csr_expect(BLOCKED_DIES, 1, "BLOCKED_DIES after a sense timeout");
    while (cycle < issue + 2 * TIMEOUT) @(negedge clk);
    job_plan = base_plan(5, 8 * 1 + 5, die_x);
    job_plan.pass[0].replica[1] = replica_with(BEH_BLOCKED, 0, 0);
    submit(job_plan);
    wait_idle(20000);
    if (cycle > issue + 4 * TIMEOUT) fail("blocked pass ran too late to prove the block");
    // the die stays blocked up to five timeouts after the issue of the expired sense
    while (cycle < issue + 4 * TIMEOUT + TIMEOUT * 3 / 4) @(negedge clk);
    job_plan = base_plan(5, 8 * 1 + 5, die_x);
    job_plan.pass[0].replica[1] = replica_with(BEH_BLOCKED, 0, 0);
    submit(job_plan);
    while (cycle < issue + 5 * TIMEOUT - 20) @(negedge clk);
    csr_expect(BLOCKED_DIES, 1, "BLOCKED_DIES just before five timeouts");
    wait_idle(20000);
    while (cycle < issue + 5 * TIMEOUT + TIMEOUT / 4 + EXPIRY_SLACK) @(negedge clk);
    csr_expect(BLOCKED_DIES, 0, "BLOCKED_DIES after the block ends");
    job_plan = base_plan(6, die_x, 8 * 7 + 5);
    submit(job_plan);
    wait_idle(20000);

    // a transfer that never ends closes its slot and blocks its die until firmware unblocks it
    job_plan = base_plan(7, 8 * 2 + 7, die_y);
    job_plan.pass[0].replica[1] = replica_with(BEH_XFER_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_idle(20000);
    csr_expect(BLOCKED_DIES, 1, "BLOCKED_DIES after a transfer timeout");
    csr_write(DIE_UNBLOCK, 32'(die_y));
    die_unblocked[die_y] = cycle;
    wait_cycles(4);
    csr_expect(BLOCKED_DIES, 0, "BLOCKED_DIES after DIE_UNBLOCK");
    job_plan = base_plan(8, die_y, 8 * 6 + 7);
    submit(job_plan);
    wait_idle(20000);
    csr_expect(TIMEOUTS, 32'(expected_timeouts), "TIMEOUTS");
  endtask

  task automatic set_timeout(input int value);
    cfg.timeout = 32'(value);
    timeout_cycles = value;
    timeout_changed_at = cycle;
  endtask

  // A long TIMEOUT is written and then a short one in mid-period. The sense outstanding across the
  // second write and one issued after it both expire 1 to 1.25 short timeouts after that write or
  // their issue, not at the end of the long period.
  task automatic run_timeout_write();
    localparam int LONG_TIMEOUT = 40_000;
    localparam int SHORT_TIMEOUT = 1000;
    job_plan_t job_plan;
    int start;
    int die_p;
    int die_q;

    die_p = 8 * 3 + 6;
    die_q = 8 * 4 + 6;
    set_timeout(LONG_TIMEOUT);
    wait_cycles(50);
    start = cycle;
    job_plan = base_plan(10, die_p, 8 * 12 + 6);
    job_plan.pass[0].replica[0] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_issued(10, 0, start);
    wait_cycles(3000);
    set_timeout(SHORT_TIMEOUT);
    job_plan = base_plan(11, die_q, 8 * 13 + 6);
    job_plan.pass[0].replica[0] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_idle(20000);
    csr_expect(TIMEOUTS, 32'(expected_timeouts), "TIMEOUTS after the timeout write");

    csr_write(DIE_UNBLOCK, 32'(die_p));
    die_unblocked[die_p] = cycle;
    csr_write(DIE_UNBLOCK, 32'(die_q));
    die_unblocked[die_q] = cycle;
    set_timeout(TIMEOUT);
  endtask

  // a late response to the previous job of a tag must not match the new job
  task automatic run_late_response();
    job_plan_t job_plan;
    int die_z;
    int start;
    logic [23:0] old_id;
    response_t late;

    die_z = 8 * 10 + 2;
    job_plan = base_plan(9, 8 * 1 + 2, die_z);
    job_plan.pass[0].replica[1] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_idle(20000);
    old_id = withheld_id[withheld_id.size()-1];
    csr_write(DIE_UNBLOCK, 32'(die_z));
    die_unblocked[die_z] = cycle;

    start = cycle;
    sense_delay_max = 600;
    job_plan = base_plan(9, 8 * 1 + 2, die_z);
    submit(job_plan);
    wait_issued(9, 1, start);
    late.due = cycle;
    late.id = old_id;
    late.status = 2'd0;
    responses.push_front(late);
    late.id = {8'd40, 1'b0, 1'b1, 14'd3};
    responses.push_front(late);
    expected_late += 2;
    wait_idle(20000);
    sense_delay_max = 300;
    csr_expect(LATE_RESPONSES, 32'(expected_late), "LATE_RESPONSES");
  endtask

  // late responses that arrive while a burst of expiries is being served
  task automatic run_expiry_race();
    job_plan_t job_plan;
    logic [31:0] blocked;
    int first;
    first = withheld_id.size();
    for (int j = 0; j < 16; j++) begin
      job_plan = base_plan(j, 8 * j + 6, 8 * ((j + 8) % 16) + 7);
      job_plan.pass[0].replica[0] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
      job_plan.pass[0].replica[1] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
      submit(job_plan);
    end
    do csr_read(BLOCKED_DIES, blocked); while (blocked == 0);
    // the dies that expired first are those of the requests issued first
    for (int i = 0; i < int'(blocked); i++) begin
      responses.push_back('{due: cycle, id: withheld_id[first+i], status: 2'd0});
    end
    expected_late += int'(blocked);
    $display("tb_seq: %0d requests expired together", blocked);
    wait_idle(40000);
    // a pass whose two dies are both blocked fails at once, pass after pass
    job_plan = base_plan(20, 8 * 0 + 6, 8 * 8 + 7);
    job_plan.desc.passes = 4'd3;
    for (int p = 0; p < 3; p++) begin
      job_plan.pass[p].replica[0] = replica_with(BEH_BLOCKED, 0, 0);
      job_plan.pass[p].replica[1] = replica_with(BEH_BLOCKED, 0, 0);
    end
    submit(job_plan);
    wait_idle(2000);
    csr_expect(LATE_RESPONSES, 32'(expected_late), "LATE_RESPONSES after the expiry race");
    csr_expect(TIMEOUTS, 32'(expected_timeouts), "TIMEOUTS after the expiry race");
    wait_cycles(6 * TIMEOUT);
  endtask

  // flash responses offered in every cycle while packet ends are reported
  task automatic run_response_flood();
    int fillers_before;
    int reports_before;
    int start;
    fillers_before = fillers_taken;
    reports_before = reports_taken;
    report_wait_max = 0;
    flood_gaps = 0;
    xfer_delay_max = 40;
    flood_responses = 1'b1;
    start = cycle;
    for (int tag = 0; tag < 24; tag++) submit(random_plan(tag, 2, 16));
    wait_idle(100000);
    flood_responses = 1'b0;
    xfer_delay_max = 400;
    wait_cycles(4);
    $display("tb_seq: flood of %0d cycles, %0d dropped responses, %0d packet ends, longest wait %0d",
             cycle - start, fillers_taken - fillers_before, reports_taken - reports_before,
             report_wait_max);
    if (flood_gaps > 1) fail($sformatf("%0d cycles without a response in the flood", flood_gaps));
    if (reports_taken - reports_before < 24) fail("too few packet ends in the flood");
    if (report_wait_max != REPORT_WAIT_LIMIT) fail("no packet end waited behind a response");
    csr_expect(LATE_RESPONSES, 32'(expected_late), "LATE_RESPONSES after the flood");
  endtask

  // one dead die under load delays only the passes that use it
  task automatic run_dead_die();
    job_plan_t job_plan;
    int dead_die;
    int submitted;
    dead_die = 8 * 15 + 7;
    watch_die = dead_die;
    max_latency_other = 0;
    submitted = 0;
    max_gap = 400;
    while (submitted < 48) begin
      int tag;
      tag = free_tag();
      if (tag < 0) begin
        @(negedge clk);
        continue;
      end
      if (submitted % 4 == 0) begin
        // the other replica sits on dies that no other job uses
        job_plan = base_plan(tag, dead_die, 8 * (submitted % 8) + 6);
        if (chance(50)) begin
          locator_t swap;
          swap = job_plan.desc.locator_a;
          job_plan.desc.locator_a = job_plan.desc.locator_b;
          job_plan.desc.locator_b = swap;
          job_plan.pass[0].replica[0] = good_replica(300);
          job_plan.pass[0].replica[1] = replica_with(BEH_DEAD, 0, 0);
        end else begin
          job_plan.pass[0].replica[0] = replica_with(BEH_DEAD, 0, 0);
        end
      end else begin
        int channel_a;
        channel_a = pick(0, 14);
        job_plan = base_plan(tag, 8 * channel_a + pick(0, 4),
                             8 * ((channel_a + pick(1, 14)) % 15) + pick(0, 4));
      end
      submit(job_plan);
      submitted++;
      @(negedge clk);
    end
    wait_idle(200000);
    if (max_latency_other >= TIMEOUT) begin
      fail($sformatf("jobs away from the dead die took up to %0d cycles", max_latency_other));
    end
    $display("tb_seq: dead die, other jobs completed within %0d cycles", max_latency_other);
    watch_die = -1;
    max_gap   = 8;
    wait_cycles(6 * TIMEOUT);
  endtask

  task automatic run_die_contention();
    job_plan_t job_plan;
    int die_x;
    int die_y;
    int start;

    // the oldest waiting pass gets the die first
    die_x = 8 * 6 + 1;
    die_sense_order[die_x].delete();
    start = cycle;
    job_plan = base_plan(0, die_x, 8 * 0 + 1);
    job_plan.pass[0].replica[1] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_issued(0, 0, start);
    for (int j = 1; j <= 5; j++) begin
      job_plan = base_plan(j, die_x, 8 * (j + 8) + 1);
      submit(job_plan);
      wait_cycles(30);
    end
    wait_idle(40000);
    if (die_sense_order[die_x].size() != 6) begin
      fail($sformatf("%0d senses on the contended die", die_sense_order[die_x].size()));
    end else begin
      for (int j = 0; j <= 5; j++) begin
        if (die_sense_order[die_x][j] != j) begin
          fail($sformatf(
               "sense %0d on the contended die went to tag %0d", j, die_sense_order[die_x][j]));
        end
      end
    end

    // contenders for two held dies arrive interleaved, and the oldest is never overtaken
    check_oldest = 1'b1;
    start = cycle;
    job_plan = base_plan(0, die_x, 8 * 0 + 7);
    job_plan.pass[0].replica[1] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    job_plan = base_plan(10, 8 * 7 + 2, 8 * 1 + 7);
    job_plan.pass[0].replica[1] = replica_with(BEH_SENSE_TIMEOUT, 0, 0);
    submit(job_plan);
    wait_issued(10, 0, start);
    for (int j = 1; j <= 6; j++) begin
      job_plan = base_plan(j, die_x, 8 * (j + 8) + 5);
      submit(job_plan);
      wait_cycles(pick(1, 8));
      job_plan = base_plan(10 + j, 8 * 7 + 2, 8 * (j + 8) + 6);
      submit(job_plan);
      wait_cycles(pick(1, 8));
    end
    wait_idle(40000);
    check_oldest = 1'b0;

    // many passes share die B with four slots, none holds a slot while it waits
    die_y = 8 * 7 + 3;
    for (int j = 0; j < 24; j++) begin
      int tag;
      tag = free_tag();
      job_plan = base_plan(tag, 8 * (j % 7) + j / 7 + 2, die_y);
      job_plan.desc.passes = 4'd2;
      job_plan.pass[0].decode = chance(30) ? DEC_NOCONV : DEC_CORRECT;
      submit(job_plan);
    end
    wait_idle(100000);
    wait_cycles(6 * TIMEOUT);
  endtask

  task automatic run_credits();
    job_plan_t job_plan;
    int issued_before;
    credit_hold   = 1'b1;
    issued_before = requests_issued;
    for (int j = 0; j < 24; j++) begin
      job_plan = base_plan(j, 8 * (j % 12) + j / 12, 8 * (12 + j % 4) + j / 4);
      submit(job_plan);
    end
    wait_cycles(1500);
    if (requests_issued - issued_before != FLASH_CREDITS) begin
      fail($sformatf(
           "%0d requests issued on %0d credits", requests_issued - issued_before, FLASH_CREDITS));
    end
    csr_expect(FLASH_CREDITS_REG, 0, "FLASH_CREDITS with every credit out");
    credit_hold = 1'b0;
    for (int c = 0; c < credits_withheld; c++) credit_due.push_back(cycle + 10 * c);
    credits_withheld = 0;
    wait_idle(100000);
    while (credit_due.size() != 0) @(negedge clk);
    wait_cycles(2);
    csr_expect(FLASH_CREDITS_REG, 32'(FLASH_CREDITS), "FLASH_CREDITS after the returns");
  endtask

  // tracked offsets, driven as calibration's change pulses
  function automatic void clear_tracking();
    mirror_state_t state;
    for (int c = 0; c < DIE_CLASSES; c++) model_tracked[c] = '0;
    model_enable = 1'b0;
    override_tag = -1;
    state.from = cycle;
    state.enable = 1'b0;
    state.tracked = model_tracked;
    mirror_history.push_back(state);
  endfunction

  int pulse_cycle;

  task automatic track_pulse(input bit enable_change, input int class_id, input int value);
    @(negedge clk);
    pulse_cycle = cycle;
    track_valid = 1'b1;
    track_change = '{enable: enable_change, class_id: class_t'(class_id), value: offset_t'(value)};
    @(negedge clk);
    track_valid = 1'b0;
    track_change = '0;
  endtask

  // only while no pass is starting, so every sense sees the new value
  task automatic track_set(input bit enable_change, input int class_id, input int value);
    track_pulse(enable_change, class_id, value);
    note_change(enable_change, class_id, value, pulse_cycle + 2);
    wait_cycles(2);
  endtask

  task automatic randomize_tracking(input bit enable);
    for (int c = 0; c < DIE_CLASSES; c++) begin
      int value;
      case (pick(0, 5))
        0: value = 127;
        1: value = -128;
        2: value = 0;
        default: value = pick(-128, 127);
      endcase
      track_set(1'b0, c, value);
    end
    track_set(1'b1, 0, int'(enable));
  endtask

  // random changes while jobs run, as moves and firmware writes would send them
  task automatic churn_tracking();
    churn_running = 1'b1;
    while (churn) begin
      bit enable_change;
      int class_id;
      int value;
      wait_cycles(pick(5, 200));
      enable_change = chance(15);
      class_id = pick(0, DIE_CLASSES - 1);
      value = enable_change ? int'(!model_enable) : pick(-128, 127);
      track_pulse(enable_change, class_id, value);
      note_change(enable_change, class_id, value, pulse_cycle + 2);
      churn_pulses++;
    end
    churn_running = 1'b0;
  endtask

  // the mirror takes a change two cycles after the pulse
  task automatic run_mirror_lag();
    for (int i = 0; i < 6; i++) begin
      int class_id;
      int value;
      offset_t previous;
      bit enable_before;
      bit enable_change;
      class_id = pick(0, DIE_CLASSES - 1);
      value = pick(-128, 127);
      enable_change = i % 3 == 2;
      if (enable_change) value = int'(!model_enable);
      previous = dut.tracked[class_id];
      enable_before = dut.track_enable;
      track_pulse(enable_change, class_id, value);
      if (dut.tracked[class_id] != previous || dut.track_enable != enable_before)
        fail("mirror changed one cycle after the pulse");
      @(negedge clk);
      if (enable_change ? dut.track_enable != value[0]
          : dut.tracked[class_id] != offset_t'(value) || dut.track_enable != enable_before) begin
        fail($sformatf("mirror after two cycles: class %0d %0d enable %0d", class_id,
                       dut.tracked[class_id], dut.track_enable));
      end
      note_change(enable_change, class_id, value, pulse_cycle + 2);
    end
    track_set(1'b1, 0, 0);
  endtask

  // Puts both replicas of a job on dies of one class, and returns the plan.
  task automatic class_job(input int tag, input int class_id, output job_plan_t job_plan);
    int die_a;
    int die_b;
    die_a = 8 * pick(0, 7) + pick(0, 7);
    die_b = 8 * ((die_a / 8 + pick(1, 15)) % 16) + pick(0, 7);
    job_plan = base_plan(tag, die_a, die_b);
    for (int r = 0; r < 2; r++) begin
      int d;
      d = r == 0 ? die_a : die_b;
      mirror_class[d] = class_t'(class_id);
      csr_write(DIE_CLASS0 + 16'(4 * d), 32'(class_id));
    end
  endtask

  // A change pulse meets the prepare stage of a pass 0 at every offset around the window, for an
  // offset change and for disabling.
  task automatic run_issue_window(input bit enable_change);
    for (int k = -2; k <= PULSE_MISSED_AFTER_ACCEPT + 2; k++) begin
      job_plan_t job_plan;
      int tag;
      int class_id;
      int old_value;
      int new_value;
      int accept;
      logic [23:0] seen;
      tag = 4 + (k + 2) % 8;
      class_id = pick(0, DIE_CLASSES - 1);
      old_value = pick(-128, 127);
      new_value = old_value == 0 ? 1 : -old_value / 2;
      track_set(1'b1, 0, 1);
      track_set(1'b0, class_id, old_value);
      class_job(tag, class_id, job_plan);
      job_plan.desc.passes = 4'd1;
      wait_cycles(4);

      seen = k <= PULSE_MISSED_AFTER_ACCEPT - 1 ? (enable_change ? 24'h0 : {3{8'(new_value)}})
                                                : {3{8'(old_value)}};
      override_tag = tag;
      override_offsets = seen;
      for (int i = (k < 0 ? k : 0); i <= (k > 0 ? k : 0); i++) begin
        @(negedge clk);
        if (i == 0) begin
          plan[tag] = job_plan;
          presented_tag = tag;
          presenting = 1'b1;
          job_valid = 1'b1;
          job = job_plan.desc;
        end
        track_valid = i == k;
        if (i == k) pulse_cycle = cycle;
        track_change = '{enable: enable_change, class_id: class_t'(class_id),
                         value: offset_t'(enable_change ? 0 : new_value)};
      end
      @(negedge clk);
      track_valid = 1'b0;
      accept = accept_cycle[tag];
      note_change(enable_change, class_id, enable_change ? 0 : new_value, pulse_cycle + 2);
      wait_idle(20000);
      override_tag = -1;
      if (sense_cycle[replica_index(tag, 0)] - accept != SENSE_AFTER_ACCEPT) begin
        fail($sformatf("sense left %0d cycles after the job was accepted",
                       sense_cycle[replica_index(tag, 0)] - accept));
      end
    end
    track_set(1'b1, 0, 0);
  endtask

  // relative entries saturating at both ends, an absolute entry and pass 0, with tracking on
  task automatic run_tracked_offsets();
    job_plan_t job_plan;
    track_set(1'b1, 0, 1);
    track_set(1'b0, 20, 100);
    track_set(1'b0, 21, -100);
    track_set(1'b0, 22, 37);

    csr_write(RECIPE_SELECT, 32'(1 << 4 | 14));
    csr_write(RECIPE_DATA, 32'h0164_9C1B);
    mirror_recipe[14][1] = 25'h164_9C1B;
    csr_write(RECIPE_SELECT, 32'(2 << 4 | 14));
    csr_write(RECIPE_DATA, 32'h00F0_1020);
    mirror_recipe[14][2] = 25'h0F0_1020;
    csr_write(RECIPE_SELECT, 32'(3 << 4 | 14));
    csr_write(RECIPE_DATA, 32'h019C_6480);
    mirror_recipe[14][3] = 25'h19C_6480;

    for (int i = 0; i < 3; i++) begin
      class_job(10 + i, 20 + i, job_plan);
      job_plan.desc.recipe = 4'd14;
      job_plan.desc.passes = 4'd4;
      for (int p = 0; p < 3; p++) job_plan.pass[p].decode = DEC_NOCONV;
      submit(job_plan);
      wait_idle(40000);
    end
    track_set(1'b1, 0, 0);
  endtask

  task automatic run_random(input int seed, input int count, input int channels);
    int submitted;
    rng_state = 32'h9E37_79B9 * 32'(seed);
    freq_ready_percent = 70;
    dispatch_ready_percent = 60;
    submitted = 0;
    while (submitted < count) begin
      int tag;
      tag = free_tag();
      if (tag >= 0) begin
        submit(random_plan(tag, 2, channels));
        submitted++;
      end
      @(negedge clk);
    end
    wait_idle(400000);
    freq_ready_percent = 100;
    dispatch_ready_percent = 100;
    csr_expect(MISCORRECTIONS, 32'(expected_miscorrections), "MISCORRECTIONS");
  endtask

  // reset while jobs are in flight, then use every port in the first cycle after it
  task automatic run_reset_mid_traffic();
    int submitted;
    int release_cycle;
    job_plan_t job_plan;
    freq_ready_percent = 80;
    submitted = 0;
    while (submitted < 40) begin
      int tag;
      tag = free_tag();
      if (tag >= 0) begin
        submit(random_plan(tag, 2, 16));
        submitted++;
      end
      @(negedge clk);
    end
    wait_cycles(pick(500, 1500));

    @(negedge clk);
    rst_n = 1'b0;
    submit_q.delete();
    jobs_dropped += jobs_accepted - jobs_completed - jobs_dropped;
    clear_model();
    job_valid = 1'b0;
    for (int d = 0; d < DIES; d++) mirror_class[d] = '0;
    for (int r = 0; r < RECIPES; r++) for (int p = 0; p < 8; p++) mirror_recipe[r][p] = '0;
    clear_tracking();
    expected_timeouts = 0;
    expected_late = 0;
    expected_miscorrections = 0;
    wait_cycles(4);

    job_plan = base_plan(17, 8 * 3 + 2, 8 * 9 + 2);
    presented_tag = 17;
    plan[17] = job_plan;
    presenting = 1'b1;
    job_valid = 1'b1;
    job = job_plan.desc;
    fresp_valid = 1'b1;
    fresp_id = {8'd33, 1'b0, 1'b0, 14'd0};
    fresp_status = 2'd0;
    expected_late++;
    csr_req.valid = 1'b1;
    csr_req.write = 1'b0;
    csr_req.addr = FLASH_CREDITS_REG;
    rst_n = 1'b1;
    release_cycle = cycle;
    @(negedge clk);
    if (!busy[17] || accept_cycle[17] != release_cycle)
      fail("job not taken in the first cycle after reset");
    if (!csr_rsp.ack || csr_rsp.rdata != 32'(FLASH_CREDITS))
      fail("register read in the first cycle after reset");
    @(negedge clk);
    csr_req = '0;
    wait_idle(20000);
    csr_expect(LATE_RESPONSES, 32'(expected_late), "LATE_RESPONSES after reset");
    run_registers();
  endtask

endmodule
