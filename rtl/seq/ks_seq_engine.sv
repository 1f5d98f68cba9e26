module ks_seq_engine
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter  int NUM_TAGS       = 128,
    parameter  int NUM_SLOTS      = 16,
    parameter  int CPL_DEPTH      = 4,
    parameter  int SLOT_REQ_DEPTH = 4,
    localparam int RECIPE_ADDR_W  = RECIPE_W + 3
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_job_valid,
    output logic                              o_job_ready,
    input  job_t                              i_job,
    input  logic                              i_result_valid,
    output logic                              o_result_ready,
    input  pass_result_t                      i_result,
    input  logic                              i_grant_valid,
    output logic                              o_grant_ready,
    input  die_grant_t                        i_grant,
    input  logic                              i_done_valid,
    output logic                              o_done_ready,
    input  flash_done_t                       i_done,
    input  logic                              i_timeout_valid,
    output logic                              o_timeout_ready,
    input  timeout_t                          i_timeout,
    input  logic                              i_slot_grant_valid,
    input  slot_grant_t                       i_slot_grant,
    output logic                              o_wait_valid,
    output die_wait_t                         o_wait,
    output logic          [              1:0] o_cmd_valid,
    output flash_cmd_t    [              1:0] o_cmd,
    output logic                              o_slot_req_valid,
    input  logic                              i_slot_req_ready,
    output slot_request_t                     o_slot_req,
    output logic                              o_dispatch_valid,
    input  logic                              i_dispatch_ready,
    output decode_job_t                       o_dispatch,
    output logic                              o_cpl_valid,
    input  logic                              i_cpl_ready,
    output completion_t                       o_cpl,
    output logic                              o_slot_close_valid,
    output slot_t                             o_slot_close_slot,
    output logic                              o_slot_close_replica,
    output logic                              o_slot_free_valid,
    output slot_t                             o_slot_free_slot,
    output logic                              o_recipe_rd_en,
    output logic          [RECIPE_ADDR_W-1:0] o_recipe_rd_addr,
    input  recipe_entry_t                     i_recipe_rd_data,
    input  class_t                            i_die_class         [DIES],
    input  offset_t                           i_tracked           [DIE_CLASSES],
    input  logic                              i_track_enable,
    input  config_t                           i_config,
    output logic                              o_miscorrection
);

  localparam int SOURCES = 6;
  localparam int SOURCE_JOB = 0;
  localparam int SOURCE_DIES = 1;
  localparam int SOURCE_FLASH = 2;
  localparam int SOURCE_TIMEOUT = 3;
  localparam int SOURCE_SLOT = 4;
  localparam int SOURCE_RESULT = 5;
  localparam int TAG_INDEX_W = $clog2(NUM_TAGS);
  localparam logic [PASS_W-1:0] PASSES_LIMIT = PASS_W'(MAX_PASSES);

  typedef struct packed {
    seq_event_t    event_data;
    job_ctx_t      ctx;
    class_t        class_a;
    class_t        class_b;
    recipe_entry_t entry;
    logic          first_pass;
    logic          track_enable;
    offset_t [1:0] tracked;
    weight_t [1:0] weight;
    logic [1:0]    erased;
    logic [1:0]    garbage;
    logic          erased_job;
    logic          no_decode;
    logic          sense_settled;
    logic [1:0]    sensed;
    logic          transfer_settled;
    logic          settles_pending;
  } prep_t;

  typedef struct packed {
    logic             wait_valid;
    die_wait_t        wait_data;
    logic [1:0]       cmd_valid;
    flash_cmd_t [1:0] cmd;
    logic             slot_req_valid;
    slot_request_t    slot_req;
    logic             dispatch_valid;
    decode_job_t      dispatch;
    logic             cpl_valid;
    completion_t      cpl;
    logic             close_valid;
    logic             close_replica;
    logic             free_valid;
    slot_t            slot;
    logic             miscorrection;
  } actions_t;

  // slot grants arrive as pulses
  logic                                    slot_grant_valid;
  logic                                    slot_grant_pop;
  logic                                    slot_grant_room;
  logic        [$clog2(NUM_SLOTS + 1)-1:0] slot_grants_count;
  logic                                    slot_grants_full;
  logic                                    slot_grants_empty;
  slot_grant_t                             slot_grant;

  ks_fifo #(
      .WIDTH($bits(slot_grant_t)),
      .DEPTH(NUM_SLOTS)
  ) slot_grants (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_slot_grant_valid && i_rst_n),
      .o_push_ready(slot_grant_room),
      .i_push_data (i_slot_grant),
      .o_pop_valid (slot_grant_valid),
      .i_pop_ready (slot_grant_pop),
      .o_pop_data  (slot_grant),
      .o_count     (slot_grants_count),
      .o_full      (slot_grants_full),
      .o_empty     (slot_grants_empty)
  );

  // Every source passes a skid register, so the arbiter's choice reaches no queue and no port.
  logic         job_valid;
  job_t         job;
  logic         grant_valid;
  die_grant_t   grant;
  logic         done_valid;
  flash_done_t  done;
  logic         timeout_valid;
  timeout_t     timeout;
  logic         slot_valid;
  slot_grant_t  slot;
  logic         result_valid;
  pass_result_t result;
  logic [SOURCES-1:0] pick;

  ks_skid #(
      .WIDTH($bits(job_t))
  ) job_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(pick[SOURCE_JOB]),
      .o_data (job)
  );

  ks_skid #(
      .WIDTH($bits(die_grant_t))
  ) grant_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_grant_valid),
      .o_ready(o_grant_ready),
      .i_data (i_grant),
      .o_valid(grant_valid),
      .i_ready(pick[SOURCE_DIES]),
      .o_data (grant)
  );

  ks_skid #(
      .WIDTH($bits(flash_done_t))
  ) done_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_valid),
      .o_ready(o_done_ready),
      .i_data (i_done),
      .o_valid(done_valid),
      .i_ready(pick[SOURCE_FLASH]),
      .o_data (done)
  );

  ks_skid #(
      .WIDTH($bits(timeout_t))
  ) timeout_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_timeout_valid),
      .o_ready(o_timeout_ready),
      .i_data (i_timeout),
      .o_valid(timeout_valid),
      .i_ready(pick[SOURCE_TIMEOUT]),
      .o_data (timeout)
  );

  ks_skid #(
      .WIDTH($bits(slot_grant_t))
  ) slot_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(slot_grant_valid),
      .o_ready(slot_grant_pop),
      .i_data (slot_grant),
      .o_valid(slot_valid),
      .i_ready(pick[SOURCE_SLOT]),
      .o_data (slot)
  );

  ks_skid #(
      .WIDTH($bits(pass_result_t))
  ) result_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_result_valid),
      .o_ready(o_result_ready),
      .i_data (i_result),
      .o_valid(result_valid),
      .i_ready(pick[SOURCE_RESULT]),
      .o_data (result)
  );

  // event selection
  logic       [SOURCES-1:0] source_valid;
  tag_t                     source_tag   [SOURCES];
  logic       [SOURCES-1:0] eligible;
  logic                     pick_valid;
  logic       [        2:0] pick_index;
  seq_event_t               picked;
  logic                     s1_valid_r;
  seq_event_t               s1_event_r;
  logic                     s2_valid_r;
  seq_event_t               s2_event_r;
  job_ctx_t                 s2_ctx_r;
  logic                     s3_valid_r;
  prep_t                    s3_r;
  logic                     w_valid_r;
  tag_t                     w_tag_r;
  job_ctx_t                 w_ctx_r;
  actions_t                 w_actions_r;
  logic                     w2_valid_r;
  tag_t                     w2_tag_r;
  job_ctx_t                 w2_ctx_r;
  logic                     w2_free_r;
  slot_t                    w2_slot_r;

  assign source_valid[SOURCE_JOB]     = job_valid;
  assign source_valid[SOURCE_DIES]    = grant_valid;
  assign source_valid[SOURCE_FLASH]   = done_valid;
  assign source_valid[SOURCE_TIMEOUT] = timeout_valid;
  assign source_valid[SOURCE_SLOT]    = slot_valid;
  assign source_valid[SOURCE_RESULT]  = result_valid;

  assign source_tag[SOURCE_JOB]       = job.tag;
  assign source_tag[SOURCE_DIES]      = grant.tag;
  assign source_tag[SOURCE_FLASH]     = done.tag;
  assign source_tag[SOURCE_TIMEOUT]   = timeout.tag;
  assign source_tag[SOURCE_SLOT]      = slot.tag;
  assign source_tag[SOURCE_RESULT]    = result.tag;

  // An event waits while an earlier event of its tag is in the two stages ahead of forwarding.
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      eligible[i] = source_valid[i]
          && !(s1_valid_r && s1_event_r.tag == source_tag[i])
          && !(s2_valid_r && s2_event_r.tag == source_tag[i]);
    end
  end

  ks_rr_arb #(
      .N(SOURCES)
  ) arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (eligible),
      .i_advance    (pick_valid),
      .o_grant      (pick),
      .o_grant_index(pick_index),
      .o_grant_valid(pick_valid)
  );

  always_comb begin
    picked         = '0;
    picked.job     = job;
    picked.blocked = grant.blocked;
    picked.flash   = done;
    picked.slot    = slot;
    picked.result  = result;
    picked.kind    = EVENT_JOB;
    if (pick[SOURCE_DIES]) picked.kind = EVENT_DIES;
    if (pick[SOURCE_FLASH]) picked.kind = EVENT_FLASH;
    if (pick[SOURCE_SLOT]) picked.kind = EVENT_SLOT;
    if (pick[SOURCE_RESULT]) picked.kind = EVENT_RESULT;
    if (pick[SOURCE_TIMEOUT]) begin
      picked.kind          = EVENT_TIMEOUT;
      picked.flash.replica = timeout.replica;
      picked.flash.kind    = timeout.kind;
    end
    picked.tag = '0;
    for (int i = 0; i < SOURCES; i++) if (pick[i]) picked.tag = picked.tag | source_tag[i];
  end

  // job contexts
  job_ctx_t ram_rdata;

  ks_ram_1r1w #(
      .WIDTH($bits(job_ctx_t)),
      .DEPTH(NUM_TAGS)
  ) contexts (
      .i_clk    (i_clk),
      .i_wr_en  (w_valid_r),
      .i_wr_addr(TAG_INDEX_W'(w_tag_r)),
      .i_wr_data(w_ctx_r),
      .i_rd_en  (pick_valid),
      .i_rd_addr(TAG_INDEX_W'(picked.tag)),
      .o_rd_data(ram_rdata)
  );

  // read stage with forwarding of the two latest writes
  job_ctx_t s1_ctx;

  always_comb begin
    if (w_valid_r && w_tag_r == s1_event_r.tag) s1_ctx = w_ctx_r;
    else if (w2_valid_r && w2_tag_r == s1_event_r.tag) s1_ctx = w2_ctx_r;
    else s1_ctx = ram_rdata;
  end

  assign o_recipe_rd_en   = s1_valid_r && s1_event_r.kind == EVENT_DIES;
  assign o_recipe_rd_addr = {s1_ctx.recipe, s1_ctx.pass[2:0]};

  // prepare stage: apply the event to the replicas and classify them
  prep_t    prep;
  job_ctx_t ctx;
  logic     event_replica;

  assign event_replica = s2_event_r.flash.replica;

  always_comb begin
    ctx = s2_ctx_r;

    if (s2_event_r.kind == EVENT_JOB) begin
      ctx           = '0;
      ctx.state     = JOB_IDLE;
      ctx.code      = s2_event_r.job.code;
      ctx.version   = s2_event_r.job.version;
      ctx.locator_a = s2_event_r.job.locator_a;
      ctx.locator_b = s2_event_r.job.locator_b;
      ctx.recipe    = s2_event_r.job.recipe;
      ctx.passes    = s2_event_r.job.passes;
      ctx.budget    = s2_event_r.job.budget;
      ctx.dest      = s2_event_r.job.dest;
    end

    case (s2_event_r.kind)
      EVENT_DIES: begin
        for (int r = 0; r < 2; r++) begin
          ctx.replica[r].sweight = '0;
          ctx.replica[r].zcount  = '0;
          if (s2_event_r.blocked[r]) begin
            ctx.replica[r].state = REPLICA_FAILED;
            ctx.flags[FLAG_BLOCKED_A+r] = 1'b1;
          end else begin
            ctx.replica[r].state = REPLICA_SENSING;
          end
        end
      end
      EVENT_FLASH: begin
        if (s2_event_r.flash.kind == KIND_SENSE) begin
          ctx.replica[event_replica].state = s2_event_r.flash.fail ? REPLICA_FAILED
                                                                   : REPLICA_SENSED;
          if (s2_event_r.flash.fail) ctx.flags[FLAG_SENSE_FAIL_A+int'(event_replica)] = 1'b1;
        end else if (!s2_event_r.flash.report) begin
          ctx.replica[event_replica].state = REPLICA_FAILED;
          ctx.flags[FLAG_SENSE_FAIL_A+int'(event_replica)] = 1'b1;
        end else if (s2_event_r.flash.packet == PACKET_OK) begin
          ctx.replica[event_replica].state   = REPLICA_DELIVERED;
          ctx.replica[event_replica].sweight = s2_event_r.flash.sweight;
          ctx.replica[event_replica].zcount  = s2_event_r.flash.zcount;
        end else begin
          ctx.replica[event_replica].state = REPLICA_FAILED;
          ctx.flags[FLAG_PACKET_A+int'(event_replica)] = 1'b1;
        end
      end
      EVENT_TIMEOUT: begin
        ctx.replica[event_replica].state = REPLICA_FAILED;
        ctx.flags[FLAG_TIMEOUT_A+int'(event_replica)] = 1'b1;
      end
      EVENT_SLOT: begin
        for (int r = 0; r < 2; r++) begin
          if (ctx.replica[r].state == REPLICA_SENSED) ctx.replica[r].state = REPLICA_TRANSFERRING;
        end
      end
      EVENT_JOB, EVENT_RESULT: ;
      default: ;
    endcase
  end

  logic     [1:0] delivered;
  logic     [1:0] remaining;
  logic           a_lower;
  sweight_t       difference;
  weight_t        higher_weight;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      delivered[r]   = ctx.replica[r].state == REPLICA_DELIVERED;
      prep.erased[r] = delivered[r] && ctx.replica[r].zcount <= i_config.erased_threshold;
      prep.sensed[r] = ctx.replica[r].state == REPLICA_SENSED;
    end
    remaining = delivered & ~prep.erased;
    prep.erased_job = prep.erased == 2'b11;

    a_lower = ctx.replica[0].sweight <= ctx.replica[1].sweight;
    difference = a_lower ? ctx.replica[1].sweight - ctx.replica[0].sweight
                         : ctx.replica[0].sweight - ctx.replica[1].sweight;
    if (difference <= i_config.weight_threshold1) higher_weight = WEIGHT_ONE;
    else if (difference <= i_config.weight_threshold2) higher_weight = WEIGHT_THREE_QUARTER;
    else if (difference <= i_config.weight_threshold3) higher_weight = WEIGHT_HALF;
    else higher_weight = WEIGHT_ZERO;

    if (remaining == 2'b11) begin
      prep.weight[0] = a_lower ? WEIGHT_ONE : higher_weight;
      prep.weight[1] = a_lower ? higher_weight : WEIGHT_ONE;
    end else begin
      for (int r = 0; r < 2; r++) begin
        prep.weight[r] = remaining[r] && ctx.replica[r].sweight <= i_config.garbage_threshold
            ? WEIGHT_ONE : WEIGHT_ZERO;
      end
    end

    for (int r = 0; r < 2; r++) prep.garbage[r] = remaining[r] && prep.weight[r] == WEIGHT_ZERO;
    prep.no_decode = prep.weight[0] == WEIGHT_ZERO && prep.weight[1] == WEIGHT_ZERO;

    prep.sense_settled = ctx.replica[0].state != REPLICA_SENSING
        && ctx.replica[1].state != REPLICA_SENSING;
    prep.transfer_settled = (ctx.replica[0].state == REPLICA_DELIVERED
        || ctx.replica[0].state == REPLICA_FAILED) && (ctx.replica[1].state == REPLICA_DELIVERED
        || ctx.replica[1].state == REPLICA_FAILED);

    // the request that settles must still be pending in the context
    prep.settles_pending = s2_event_r.flash.kind == KIND_SENSE
        ? s2_ctx_r.replica[event_replica].state == REPLICA_SENSING
        : s2_ctx_r.replica[event_replica].state == REPLICA_TRANSFERRING;

    prep.class_a = i_die_class[die_index(ctx.locator_a.channel[3:0], ctx.locator_a.die[2:0])];
    prep.class_b = i_die_class[die_index(ctx.locator_b.channel[3:0], ctx.locator_b.die[2:0])];
    prep.first_pass   = ctx.pass == '0;
    prep.entry        = prep.first_pass ? '0 : i_recipe_rd_data;
    prep.track_enable = i_track_enable;
    prep.tracked[0]   = i_tracked[prep.class_a];
    prep.tracked[1]   = i_tracked[prep.class_b];
    prep.ctx = ctx;
    prep.event_data = s2_event_r;
  end

  // The tracked offset is looked up in the prepare stage and added here, so the issue keeps its
  // release 1.0 latency.
  offsets_t [1:0] sense;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      sense[r] = sense_offsets(s3_r.entry, s3_r.first_pass, s3_r.track_enable, s3_r.tracked[r]);
    end
  end

  // decide stage
  job_ctx_t  next;
  actions_t  actions;
  req_kind_e settled_kind;
  logic      settled_replica;
  logic      classify;
  logic      end_pass;
  logic      finish;
  status_e   status;

  assign settled_kind    = s3_r.event_data.flash.kind;
  assign settled_replica = s3_r.event_data.flash.replica;

  always_comb begin
    next         = s3_r.ctx;
    actions      = '0;
    classify     = 1'b0;
    end_pass     = 1'b0;
    finish       = 1'b0;
    status       = STATUS_UNCORRECTABLE;
    actions.slot = s3_r.ctx.slot;

    case (s3_r.event_data.kind)
      EVENT_JOB: begin
        next.state = JOB_WAIT_DIES;
        actions.wait_valid = 1'b1;
      end
      EVENT_DIES: begin
        next.state = JOB_SENSE;
        for (int r = 0; r < 2; r++) begin
          actions.cmd_valid[r] = !s3_r.event_data.blocked[r];
          actions.cmd[r].tag = s3_r.event_data.tag;
          actions.cmd[r].kind = KIND_SENSE;
          actions.cmd[r].replica = r == 1;
          actions.cmd[r].locator = r == 0 ? next.locator_a : next.locator_b;
          actions.cmd[r].offsets = sense[r];
          actions.cmd[r].xfer = '0;
          next.record[r] = sense_record(sense[r]);
        end
        if (s3_r.event_data.blocked == 2'b11) begin
          next.excluded = 2'b11;
          end_pass = 1'b1;
        end
      end
      EVENT_FLASH, EVENT_TIMEOUT: begin
        if (settled_kind == KIND_SENSE) begin
          if (s3_r.sense_settled) begin
            if (s3_r.sensed != 2'b00) begin
              next.state = JOB_WAIT_SLOT;
              actions.slot_req_valid = 1'b1;
            end else begin
              next.excluded = 2'b11;
              end_pass = 1'b1;
            end
          end
        end else begin
          actions.close_valid = s3_r.event_data.kind == EVENT_TIMEOUT
              || !s3_r.event_data.flash.report;
          actions.close_replica = settled_replica;
          classify = s3_r.transfer_settled;
        end
      end
      EVENT_SLOT: begin
        next.state = JOB_TRANSFER;
        next.slot  = s3_r.event_data.slot.slot;
        next.gen   = s3_r.event_data.slot.gen;
        for (int r = 0; r < 2; r++) begin
          actions.cmd_valid[r] = next.replica[r].state == REPLICA_TRANSFERRING;
          actions.cmd[r].tag = s3_r.event_data.tag;
          actions.cmd[r].kind = KIND_TRANSFER;
          actions.cmd[r].replica = r == 1;
          actions.cmd[r].locator = r == 0 ? next.locator_a : next.locator_b;
          actions.cmd[r].offsets = '0;
          actions.cmd[r].xfer.slot = s3_r.event_data.slot.slot;
          actions.cmd[r].xfer.replica = r == 1;
          actions.cmd[r].xfer.gen = s3_r.event_data.slot.gen;
        end
      end
      EVENT_RESULT: begin
        next.iterations = s3_r.event_data.result.iterations;
        next.flags[FLAG_CALIBRATED] = s3_r.event_data.result.calibrated;
        if (s3_r.event_data.result.host_error) begin
          finish = 1'b1;
          status = STATUS_HOST_ERROR;
        end else if (s3_r.event_data.result.converged && s3_r.event_data.result.crc_ok) begin
          finish = 1'b1;
          status = next.excluded != 2'b00 ? STATUS_CORRECTED_SINGLE : STATUS_CORRECTED;
        end else begin
          if (s3_r.event_data.result.converged) begin
            next.flags[FLAG_CRC_FAIL] = 1'b1;
            actions.miscorrection = 1'b1;
          end
          end_pass = 1'b1;
        end
      end
      default: ;
    endcase

    if (classify) begin
      for (int r = 0; r < 2; r++) begin
        if (s3_r.erased[r]) next.flags[FLAG_ERASED_A+r] = 1'b1;
        if (s3_r.garbage[r]) next.flags[FLAG_GARBAGE_A+r] = 1'b1;
      end
      next.excluded = {s3_r.weight[1] == WEIGHT_ZERO, s3_r.weight[0] == WEIGHT_ZERO};
      if (s3_r.erased_job) begin
        next.excluded = 2'b00;
        actions.free_valid = 1'b1;
        finish = 1'b1;
        status = STATUS_ERASED;
      end else if (s3_r.no_decode) begin
        actions.free_valid = 1'b1;
        end_pass = 1'b1;
      end else begin
        next.state = JOB_DECODE;
        actions.dispatch_valid = 1'b1;
      end
    end

    if (end_pass) begin
      if (next.pass + 1'b1 < next.passes) begin
        next.pass  = next.pass + 1'b1;
        next.state = JOB_WAIT_DIES;
        for (int r = 0; r < 2; r++) next.replica[r] = '0;
        actions.wait_valid = 1'b1;
      end else begin
        finish = 1'b1;
      end
    end

    if (finish) next.state = JOB_IDLE;

    actions.cpl_valid          = finish;
    actions.cpl.tag            = s3_r.event_data.tag;
    actions.cpl.status         = status;
    actions.cpl.passes         = next.pass + 1'b1;
    actions.cpl.iterations     = 8'(next.iterations);
    actions.cpl.excluded       = next.excluded;
    actions.cpl.sweight_a      = next.replica[0].sweight;
    actions.cpl.sweight_b      = next.replica[1].sweight;
    actions.cpl.zcount_a       = next.replica[0].zcount;
    actions.cpl.zcount_b       = next.replica[1].zcount;
    actions.cpl.flags          = next.flags;

    actions.wait_data.tag      = s3_r.event_data.tag;
    actions.wait_data.die_a    = die_index(next.locator_a.channel[3:0], next.locator_a.die[2:0]);
    actions.wait_data.die_b    = die_index(next.locator_b.channel[3:0], next.locator_b.die[2:0]);

    actions.slot_req.tag       = s3_r.event_data.tag;
    actions.slot_req.code      = next.code;
    actions.slot_req.version   = next.version;
    actions.slot_req.open      = s3_r.sensed;
    actions.slot_req.locator_a = next.locator_a;
    actions.slot_req.locator_b = next.locator_b;

    actions.dispatch.tag       = s3_r.event_data.tag;
    actions.dispatch.slot      = next.slot;
    actions.dispatch.code      = next.code;
    actions.dispatch.version   = next.version;
    actions.dispatch.weight_a  = s3_r.weight[0];
    actions.dispatch.weight_b  = s3_r.weight[1];
    actions.dispatch.class_a   = s3_r.class_a;
    actions.dispatch.class_b   = s3_r.class_b;
    actions.dispatch.record_a  = next.record[0];
    actions.dispatch.record_b  = next.record[1];
    actions.dispatch.budget    = next.budget;
    actions.dispatch.dest      = next.dest;
  end

  // pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
      w2_valid_r <= 1'b0;
      w2_free_r  <= 1'b0;
    end else begin
      s1_valid_r <= pick_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      w_valid_r  <= s3_valid_r;
      w2_valid_r <= w_valid_r;
      w2_free_r  <= w_valid_r && w_actions_r.free_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_event_r  <= picked;
    s2_event_r  <= s1_event_r;
    s2_ctx_r    <= s1_ctx;
    s3_r        <= prep;
    w_tag_r     <= s3_r.event_data.tag;
    w_ctx_r     <= next;
    w_actions_r <= actions;
    w2_tag_r    <= w_tag_r;
    w2_ctx_r    <= w_ctx_r;
    w2_slot_r   <= w_actions_r.slot;
  end

  // actions
  logic cpl_room;
  logic slot_req_room;
  logic dispatch_room;
  logic [$clog2(SLOT_REQ_DEPTH + 1)-1:0] slot_requests_count;
  logic slot_requests_full;
  logic slot_requests_empty;
  logic [$clog2(NUM_SLOTS + 1)-1:0] dispatches_count;
  logic dispatches_full;
  logic dispatches_empty;
  logic [$clog2(CPL_DEPTH + 1)-1:0] completions_count;
  logic completions_full;
  logic completions_empty;

  assign o_wait_valid         = w_valid_r && w_actions_r.wait_valid;
  assign o_wait               = w_actions_r.wait_data;
  assign o_cmd_valid          = w_valid_r ? w_actions_r.cmd_valid : 2'b00;
  assign o_cmd                = w_actions_r.cmd;

  assign o_slot_close_valid   = w_valid_r && w_actions_r.close_valid && i_rst_n;
  assign o_slot_close_slot    = w_actions_r.slot;
  assign o_slot_close_replica = w_actions_r.close_replica;

  // A pass that closes a transfer can also free its slot, so the free follows one cycle later.
  assign o_slot_free_valid    = w2_free_r && i_rst_n;
  assign o_slot_free_slot     = w2_slot_r;
  assign o_miscorrection      = w_valid_r && w_actions_r.miscorrection;

  ks_fifo #(
      .WIDTH($bits(slot_request_t)),
      .DEPTH(SLOT_REQ_DEPTH)
  ) slot_requests (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_valid_r && w_actions_r.slot_req_valid),
      .o_push_ready(slot_req_room),
      .i_push_data (w_actions_r.slot_req),
      .o_pop_valid (o_slot_req_valid),
      .i_pop_ready (i_slot_req_ready),
      .o_pop_data  (o_slot_req),
      .o_count     (slot_requests_count),
      .o_full      (slot_requests_full),
      .o_empty     (slot_requests_empty)
  );

  ks_fifo #(
      .WIDTH($bits(decode_job_t)),
      .DEPTH(NUM_SLOTS)
  ) dispatches (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_valid_r && w_actions_r.dispatch_valid),
      .o_push_ready(dispatch_room),
      .i_push_data (w_actions_r.dispatch),
      .o_pop_valid (o_dispatch_valid),
      .i_pop_ready (i_dispatch_ready),
      .o_pop_data  (o_dispatch),
      .o_count     (dispatches_count),
      .o_full      (dispatches_full),
      .o_empty     (dispatches_empty)
  );

  ks_fifo #(
      .WIDTH($bits(completion_t)),
      .DEPTH(CPL_DEPTH)
  ) completions (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_valid_r && w_actions_r.cpl_valid),
      .o_push_ready(cpl_room),
      .i_push_data (w_actions_r.cpl),
      .o_pop_valid (o_cpl_valid),
      .i_pop_ready (i_cpl_ready),
      .o_pop_data  (o_cpl),
      .o_count     (completions_count),
      .o_full      (completions_full),
      .o_empty     (completions_empty)
  );

  // queue status, the timeout setting and the winner index are not needed here
  logic unused_status;
  assign unused_status = ^{slot_grants_count, slot_grants_full, slot_grants_empty,
      slot_requests_count, slot_requests_full, slot_requests_empty, dispatches_count,
      dispatches_full, dispatches_empty, completions_count, completions_full, completions_empty,
      i_config.timeout, pick_index};

`ifndef SYNTHESIS
  // jobs in flight, kept for the checks only
  logic [NUM_TAGS-1:0] active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
    end else if (w_valid_r) begin
      if (w_actions_r.cpl_valid) active_r[TAG_INDEX_W'(w_tag_r)] <= 1'b0;
      else active_r[TAG_INDEX_W'(w_tag_r)] <= 1'b1;
    end
  end

  a_accept_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_r.event_data.kind == EVENT_JOB
      |-> !active_r[TAG_INDEX_W'(s3_r.event_data.tag)]);
  a_event_of_live_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_r.event_data.kind != EVENT_JOB
      |-> active_r[TAG_INDEX_W'(s3_r.event_data.tag)]);
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_actions_r.cpl_valid |-> active_r[TAG_INDEX_W'(w_tag_r)]);
  a_event_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> (s3_r.event_data.kind == EVENT_JOB)
      || (s3_r.event_data.kind == EVENT_DIES && s3_r.ctx.state == JOB_WAIT_DIES)
      || (s3_r.event_data.kind == EVENT_SLOT && s3_r.ctx.state == JOB_WAIT_SLOT)
      || (s3_r.event_data.kind == EVENT_RESULT && s3_r.ctx.state == JOB_DECODE)
      || ((s3_r.event_data.kind == EVENT_FLASH || s3_r.event_data.kind == EVENT_TIMEOUT)
          && settled_kind == KIND_SENSE && s3_r.ctx.state == JOB_SENSE)
      || ((s3_r.event_data.kind == EVENT_FLASH || s3_r.event_data.kind == EVENT_TIMEOUT)
          && settled_kind == KIND_TRANSFER && s3_r.ctx.state == JOB_TRANSFER));
  a_settle_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && (s3_r.event_data.kind == EVENT_FLASH || s3_r.event_data.kind == EVENT_TIMEOUT)
      |-> s3_r.settles_pending);
  a_pass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_ctx_r.state != JOB_IDLE |-> w_ctx_r.pass < w_ctx_r.passes
      && w_ctx_r.passes <= PASSES_LIMIT);
  a_completion_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_actions_r.cpl_valid |-> w_actions_r.cpl.passes <= w_ctx_r.passes);
  a_slot_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_grant_valid |-> slot_grant_room);
  a_slot_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_actions_r.slot_req_valid |-> slot_req_room);
  a_dispatch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_actions_r.dispatch_valid |-> dispatch_room);
  a_cpl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_actions_r.cpl_valid |-> cpl_room);
  a_cpl_consumer_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> i_cpl_ready);
  a_slot_req_consumer_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_req_valid |-> i_slot_req_ready);
  a_dispatch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch_valid && !i_dispatch_ready |=> o_dispatch_valid && $stable(
      o_dispatch
  ));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_job_ready && !o_result_ready && !o_cpl_valid && !o_dispatch_valid
      && !o_slot_req_valid && !o_slot_close_valid && !o_slot_free_valid);

  // sense offsets restated in integers
  logic issue;
  int   expected [2][3];
  int   entry_plane [3];
  int   sum;
  logic [1:0] saturated_high;
  logic [1:0] saturated_low;

  assign issue = s3_valid_r && s3_r.event_data.kind == EVENT_DIES;

  always_comb begin
    entry_plane[0] = int'(s3_r.entry.offsets.hard);
    entry_plane[1] = int'(s3_r.entry.offsets.strobe1);
    entry_plane[2] = int'(s3_r.entry.offsets.strobe2);
    saturated_high = '0;
    saturated_low  = '0;
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < 3; p++) begin
        sum = entry_plane[p] + int'(s3_r.tracked[r]);
        if (!s3_r.track_enable) expected[r][p] = s3_r.first_pass ? 0 : entry_plane[p];
        else if (s3_r.first_pass) expected[r][p] = int'(s3_r.tracked[r]);
        else if (!s3_r.entry.relative) expected[r][p] = entry_plane[p];
        else if (sum > 127) expected[r][p] = 127;
        else if (sum < -128) expected[r][p] = -128;
        else expected[r][p] = sum;
        if (s3_r.track_enable && !s3_r.first_pass && s3_r.entry.relative) begin
          if (sum > 127) saturated_high[r] = 1'b1;
          if (sum < -128) saturated_low[r] = 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_sense_checks
    a_sense_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue |-> int'(sense[r].hard) == expected[r][0] && int'(sense[r].strobe1) == expected[r][1]
        && int'(sense[r].strobe2) == expected[r][2]);
    a_sense_release_1_0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !s3_r.track_enable
        |-> sense[r] == (s3_r.first_pass ? offsets_t'('0) : s3_r.entry.offsets));
    a_sense_leaves :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && issue && !s3_r.event_data.blocked[r]
        |=> o_cmd_valid[r] && o_cmd[r].kind == KIND_SENSE && o_cmd[r].offsets == $past(sense[r])
        && w_ctx_r.record[r] == sense_record(o_cmd[r].offsets));
    a_record_level :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue |-> next.record[r].level == (sense[r].strobe1 == sense[r].hard
        && sense[r].strobe2 == sense[r].hard));

    c_pass0_enabled :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !s3_r.event_data.blocked[r] && s3_r.track_enable && s3_r.first_pass
        && s3_r.tracked[r] != '0);
    c_relative_high :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !s3_r.event_data.blocked[r] && saturated_high[r]);
    c_relative_low :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !s3_r.event_data.blocked[r] && saturated_low[r]);
    c_absolute_enabled :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !s3_r.event_data.blocked[r] && s3_r.track_enable && !s3_r.first_pass
        && !s3_r.entry.relative && s3_r.tracked[r] != '0);
    c_disabled_tracked :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        issue && !s3_r.event_data.blocked[r] && !s3_r.track_enable && s3_r.tracked[r] != '0);
  end

  a_dispatch_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_valid_r && w_actions_r.dispatch_valid
      |-> w_actions_r.dispatch.record_a == w_ctx_r.record[0]
      && w_actions_r.dispatch.record_b == w_ctx_r.record[1]);
`endif

endmodule
