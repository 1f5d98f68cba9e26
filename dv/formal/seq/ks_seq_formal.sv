module ks_seq_formal
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter  int NUM_TAGS      = 2,
    parameter  int NUM_SLOTS     = 2,
    parameter  int QUEUE_DEPTH   = 4,
    localparam int RECIPE_ADDR_W = RECIPE_W + 3
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_job_valid,
    input job_t         i_job,
    input logic         i_result_valid,
    input pass_result_t i_result,
    input logic         i_grant_valid,
    input die_grant_t   i_grant,
    input logic         i_done_valid,
    input flash_done_t  i_done,
    input logic         i_timeout_valid,
    input timeout_t     i_timeout,
    input logic         i_slot_grant_valid,
    input slot_grant_t  i_slot_grant,
    input logic         i_slot_req_ready,
    input logic         i_dispatch_ready,
    input logic         i_cpl_ready,
    input recipe_entry_t i_recipe_rd_data,
    input class_t       i_die_class       [DIES],
    input offset_t      i_tracked         [DIE_CLASSES],
    input logic         i_track_enable,
    input config_t      i_config
);

  // reset in the first cycle, free afterwards
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  logic                              job_ready;
  logic                              result_ready;
  logic                              grant_ready;
  logic                              done_ready;
  logic                              timeout_ready;
  logic                              wait_valid;
  die_wait_t                         wait_data;
  logic          [              1:0] cmd_valid;
  flash_cmd_t    [              1:0] cmd;
  logic                              slot_req_valid;
  slot_request_t                     slot_req;
  logic                              dispatch_valid;
  decode_job_t                       dispatch;
  logic                              cpl_valid;
  completion_t                       cpl;
  logic                              slot_close_valid;
  slot_t                             slot_close_slot;
  logic                              slot_close_replica;
  logic                              slot_free_valid;
  slot_t                             slot_free_slot;
  logic                              recipe_rd_en;
  logic          [RECIPE_ADDR_W-1:0] recipe_rd_addr;
  logic                              miscorrection;

  ks_seq_engine #(
      .NUM_TAGS      (NUM_TAGS),
      .NUM_SLOTS     (NUM_SLOTS),
      .CPL_DEPTH     (QUEUE_DEPTH),
      .SLOT_REQ_DEPTH(QUEUE_DEPTH)
  ) engine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (i_job_valid),
      .o_job_ready         (job_ready),
      .i_job               (i_job),
      .i_result_valid      (i_result_valid),
      .o_result_ready      (result_ready),
      .i_result            (i_result),
      .i_grant_valid       (i_grant_valid),
      .o_grant_ready       (grant_ready),
      .i_grant             (i_grant),
      .i_done_valid        (i_done_valid),
      .o_done_ready        (done_ready),
      .i_done              (i_done),
      .i_timeout_valid     (i_timeout_valid),
      .o_timeout_ready     (timeout_ready),
      .i_timeout           (i_timeout),
      .i_slot_grant_valid  (i_slot_grant_valid),
      .i_slot_grant        (i_slot_grant),
      .o_wait_valid        (wait_valid),
      .o_wait              (wait_data),
      .o_cmd_valid         (cmd_valid),
      .o_cmd               (cmd),
      .o_slot_req_valid    (slot_req_valid),
      .i_slot_req_ready    (i_slot_req_ready),
      .o_slot_req          (slot_req),
      .o_dispatch_valid    (dispatch_valid),
      .i_dispatch_ready    (i_dispatch_ready),
      .o_dispatch          (dispatch),
      .o_cpl_valid         (cpl_valid),
      .i_cpl_ready         (i_cpl_ready),
      .o_cpl               (cpl),
      .o_slot_close_valid  (slot_close_valid),
      .o_slot_close_slot   (slot_close_slot),
      .o_slot_close_replica(slot_close_replica),
      .o_slot_free_valid   (slot_free_valid),
      .o_slot_free_slot    (slot_free_slot),
      .o_recipe_rd_en      (recipe_rd_en),
      .o_recipe_rd_addr    (recipe_rd_addr),
      .i_recipe_rd_data    (i_recipe_rd_data),
      .i_die_class         (i_die_class),
      .i_tracked           (i_tracked),
      .i_track_enable      (i_track_enable),
      .i_config            (i_config),
      .o_miscorrection     (miscorrection)
  );

  ks_seq_props #(
      .NUM_TAGS(NUM_TAGS)
  ) props (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .job_valid       (i_job_valid),
      .job_ready       (job_ready),
      .job             (i_job),
      .grant_valid     (i_grant_valid),
      .grant_ready     (grant_ready),
      .grant           (i_grant),
      .done_valid      (i_done_valid),
      .done_ready      (done_ready),
      .done            (i_done),
      .timeout_valid   (i_timeout_valid),
      .timeout_ready   (timeout_ready),
      .timeout         (i_timeout),
      .slot_grant_valid(i_slot_grant_valid),
      .slot_grant      (i_slot_grant),
      .result_valid    (i_result_valid),
      .result_ready    (result_ready),
      .result          (i_result),
      .wait_valid      (wait_valid),
      .wait_data       (wait_data),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd),
      .slot_req_valid  (slot_req_valid),
      .slot_req_ready  (i_slot_req_ready),
      .slot_req        (slot_req),
      .dispatch_valid  (dispatch_valid),
      .dispatch_ready  (i_dispatch_ready),
      .dispatch        (dispatch),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (i_cpl_ready),
      .cpl             (cpl)
  );


  // Proof helpers. Every job in flight has exactly the requests and events that the state of its
  // latest context calls for, each in one place: an output action, a queue, the environment, a
  // skid register or the pipeline.

  job_ctx_t                   latest            [   NUM_TAGS];
  int                         job_tokens        [   NUM_TAGS];
  int                         die_tokens        [   NUM_TAGS];
  int                         sense_tokens      [   NUM_TAGS] [2];
  int                         move_tokens       [   NUM_TAGS] [2];
  int                         slot_tokens       [   NUM_TAGS];
  int                         decode_tokens     [   NUM_TAGS];
  int                         cpl_tokens        [   NUM_TAGS];
  int                         stage_events      [   NUM_TAGS];
  logic                       w_wait            [   NUM_TAGS];
  logic          [PASS_W-1:0] cpl_passes        [   NUM_TAGS];
  logic                       cpl_passes_ok     [   NUM_TAGS];
  logic                       job_passes_ok     [   NUM_TAGS];

  job_t                       job_out;
  job_t                       job_skid;
  die_grant_t                 grant_out;
  die_grant_t                 grant_skid;
  flash_done_t                done_out;
  flash_done_t                done_skid;
  timeout_t                   timeout_out;
  timeout_t                   timeout_skid;
  slot_grant_t                slot_out;
  slot_grant_t                slot_skid;
  pass_result_t               result_out;
  pass_result_t               result_skid;
  seq_event_t                 stage_event       [          3];
  logic                       stage_valid       [          3];
  slot_grant_t                slot_grant_entry  [  NUM_SLOTS];
  slot_request_t              slot_request_entry[QUEUE_DEPTH];
  decode_job_t                dispatch_entry    [  NUM_SLOTS];
  completion_t                cpl_entry         [QUEUE_DEPTH];

  assign job_out        = job_t'(engine.job_skid.out_data_r);
  assign job_skid       = job_t'(engine.job_skid.skid_data_r);
  assign grant_out      = die_grant_t'(engine.grant_skid.out_data_r);
  assign grant_skid     = die_grant_t'(engine.grant_skid.skid_data_r);
  assign done_out       = flash_done_t'(engine.done_skid.out_data_r);
  assign done_skid      = flash_done_t'(engine.done_skid.skid_data_r);
  assign timeout_out    = timeout_t'(engine.timeout_skid.out_data_r);
  assign timeout_skid   = timeout_t'(engine.timeout_skid.skid_data_r);
  assign slot_out       = slot_grant_t'(engine.slot_skid.out_data_r);
  assign slot_skid      = slot_grant_t'(engine.slot_skid.skid_data_r);
  assign result_out     = pass_result_t'(engine.result_skid.out_data_r);
  assign result_skid    = pass_result_t'(engine.result_skid.skid_data_r);
  assign stage_event[0] = engine.s1_event_r;
  assign stage_event[1] = engine.s2_event_r;
  assign stage_event[2] = engine.s3_r.event_data;
  assign stage_valid[0] = engine.s1_valid_r;
  assign stage_valid[1] = engine.s2_valid_r;
  assign stage_valid[2] = engine.s3_valid_r;

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_small_queues
    assign slot_grant_entry[i] = slot_grant_t'(engine.slot_grants.g_flops.entries[i]);
    assign dispatch_entry[i]   = decode_job_t'(engine.dispatches.g_flops.entries[i]);
  end

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_large_queues
    assign slot_request_entry[i] = slot_request_t'(engine.slot_requests.g_flops.entries[i]);
    assign cpl_entry[i] = completion_t'(engine.completions.g_flops.entries[i]);
  end

  function automatic logic listed(input int position, input int read, input int count,
                                  input int depth);
    return ((position - read + depth) % depth) < count;
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      latest[t] = (engine.w_valid_r && int'(engine.w_tag_r) == t) ? engine.w_ctx_r :
          job_ctx_t'(engine.contexts.g_flops.memory[t]);
      w_wait[t] = engine.w_valid_r && int'(engine.w_tag_r) == t && engine.w_actions_r.wait_valid;

      job_tokens[t] = int'(engine.job_skid.out_valid_r && int'(job_out.tag) == t) +
          int'(engine.job_skid.skid_valid_r && int'(job_skid.tag) == t);
      die_tokens[t] = int'(w_wait[t]) + int'(props.waiting_r[t]) +
          int'(engine.grant_skid.out_valid_r && int'(grant_out.tag) == t) +
          int'(engine.grant_skid.skid_valid_r && int'(grant_skid.tag) == t);
      slot_tokens[t] = int'(engine.w_valid_r && int'(engine.w_tag_r) == t &&
          engine.w_actions_r.slot_req_valid) + int'(props.slot_due_r[t]) +
          int'(engine.slot_skid.out_valid_r && int'(slot_out.tag) == t) +
          int'(engine.slot_skid.skid_valid_r && int'(slot_skid.tag) == t);
      decode_tokens[t] = int'(engine.w_valid_r && int'(engine.w_tag_r) == t &&
          engine.w_actions_r.dispatch_valid) + int'(props.decoding_r[t]) +
          int'(engine.result_skid.out_valid_r && int'(result_out.tag) == t) +
          int'(engine.result_skid.skid_valid_r && int'(result_skid.tag) == t);
      cpl_tokens[t] = int'(engine.w_valid_r && int'(engine.w_tag_r) == t &&
          engine.w_actions_r.cpl_valid);
      cpl_passes_ok[t] = !(engine.w_valid_r && int'(engine.w_tag_r) == t &&
          engine.w_actions_r.cpl_valid) || engine.w_actions_r.cpl.passes == props.started_r[t];
      stage_events[t] = 0;
      job_passes_ok[t] = (!engine.job_skid.out_valid_r || int'(job_out.tag) != t ||
          job_out.passes == props.passes_r[t]) && (!engine.job_skid.skid_valid_r ||
          int'(job_skid.tag) != t || job_skid.passes == props.passes_r[t]);

      for (int r = 0; r < 2; r++) begin
        sense_tokens[t][r] = int'(props.sensing_r[t][r]) +
            int'(engine.w_valid_r && int'(engine.w_tag_r) == t && engine.w_actions_r.cmd_valid[r]
            && engine.w_actions_r.cmd[r].kind == KIND_SENSE) +
            int'(engine.done_skid.out_valid_r && int'(done_out.tag) == t &&
            done_out.kind == KIND_SENSE && int'(done_out.replica) == r) +
            int'(engine.done_skid.skid_valid_r && int'(done_skid.tag) == t &&
            done_skid.kind == KIND_SENSE && int'(done_skid.replica) == r) +
            int'(engine.timeout_skid.out_valid_r && int'(timeout_out.tag) == t &&
            timeout_out.kind == KIND_SENSE && int'(timeout_out.replica) == r) +
            int'(engine.timeout_skid.skid_valid_r && int'(timeout_skid.tag) == t &&
            timeout_skid.kind == KIND_SENSE && int'(timeout_skid.replica) == r);
        move_tokens[t][r] = int'(props.moving_r[t][r]) +
            int'(engine.w_valid_r && int'(engine.w_tag_r) == t && engine.w_actions_r.cmd_valid[r]
            && engine.w_actions_r.cmd[r].kind == KIND_TRANSFER) +
            int'(engine.done_skid.out_valid_r && int'(done_out.tag) == t &&
            done_out.kind == KIND_TRANSFER && int'(done_out.replica) == r) +
            int'(engine.done_skid.skid_valid_r && int'(done_skid.tag) == t &&
            done_skid.kind == KIND_TRANSFER && int'(done_skid.replica) == r) +
            int'(engine.timeout_skid.out_valid_r && int'(timeout_out.tag) == t &&
            timeout_out.kind == KIND_TRANSFER && int'(timeout_out.replica) == r) +
            int'(engine.timeout_skid.skid_valid_r && int'(timeout_skid.tag) == t &&
            timeout_skid.kind == KIND_TRANSFER && int'(timeout_skid.replica) == r);
      end

      for (int k = 0; k < 3; k++) begin
        if (stage_valid[k] && int'(stage_event[k].tag) == t) begin
          stage_events[t] += 1;
          case (stage_event[k].kind)
            EVENT_JOB: begin
              job_tokens[t] += 1;
              if (stage_event[k].job.passes != props.passes_r[t]) job_passes_ok[t] = 1'b0;
            end
            EVENT_DIES:   die_tokens[t] += 1;
            EVENT_SLOT:   slot_tokens[t] += 1;
            EVENT_RESULT: decode_tokens[t] += 1;
            default: begin
              if (stage_event[k].flash.kind == KIND_SENSE) begin
                sense_tokens[t][stage_event[k].flash.replica] += 1;
              end else begin
                move_tokens[t][stage_event[k].flash.replica] += 1;
              end
            end
          endcase
        end
      end

      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (listed(
                i,
                int'(engine.slot_grants.g_flops.rd_ptr_r),
                int'(engine.slot_grants.count_r),
                NUM_SLOTS
            ) && int'(slot_grant_entry[i].tag) == t)
          slot_tokens[t] += 1;
        if (listed(
                i,
                int'(engine.dispatches.g_flops.rd_ptr_r),
                int'(engine.dispatches.count_r),
                NUM_SLOTS
            ) && int'(dispatch_entry[i].tag) == t)
          decode_tokens[t] += 1;
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (listed(
                i,
                int'(engine.slot_requests.g_flops.rd_ptr_r),
                int'(engine.slot_requests.count_r),
                4
            ) && int'(slot_request_entry[i].tag) == t)
          slot_tokens[t] += 1;
        if (listed(
                i, int'(engine.completions.g_flops.rd_ptr_r), int'(engine.completions.count_r), 4
            ) && int'(cpl_entry[i].tag) == t) begin
          cpl_tokens[t] += 1;
          if (cpl_entry[i].passes != props.started_r[t]) cpl_passes_ok[t] = 1'b0;
        end
      end
    end
  end

  // replica states that each job state allows, with at least one replica still open where the
  // job waits on the flash port
  function automatic logic replicas_fit(input job_ctx_t ctx);
    logic [1:0] idle;
    logic [1:0] sensing;
    logic [1:0] sensed;
    logic [1:0] moving;
    logic [1:0] settled;
    for (int r = 0; r < 2; r++) begin
      idle[r] = ctx.replica[r].state == REPLICA_IDLE;
      sensing[r] = ctx.replica[r].state == REPLICA_SENSING;
      sensed[r] = ctx.replica[r].state == REPLICA_SENSED;
      moving[r] = ctx.replica[r].state == REPLICA_TRANSFERRING;
      settled[r] = ctx.replica[r].state == REPLICA_DELIVERED ||
          ctx.replica[r].state == REPLICA_FAILED;
    end
    case (ctx.state)
      JOB_WAIT_DIES: return idle == 2'b11;
      JOB_SENSE: return sensing != '0 && (sensing | sensed | settled) == 2'b11;
      JOB_WAIT_SLOT: return sensed != '0 && (sensed | settled) == 2'b11;
      JOB_TRANSFER: return moving != '0 && (moving | settled) == 2'b11;
      JOB_DECODE: return settled == 2'b11;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic known(input tag_t tag);
    return int'(tag) < NUM_TAGS;
  endfunction

  logic tags_known;

  always_comb begin
    tags_known = 1'b1;
    if (engine.w_valid_r && !known(engine.w_tag_r)) tags_known = 1'b0;
    if (engine.w2_valid_r && !known(engine.w2_tag_r)) tags_known = 1'b0;
    if (engine.job_skid.out_valid_r && !known(job_out.tag)) tags_known = 1'b0;
    if (engine.job_skid.skid_valid_r && !known(job_skid.tag)) tags_known = 1'b0;
    if (engine.grant_skid.out_valid_r && !known(grant_out.tag)) tags_known = 1'b0;
    if (engine.grant_skid.skid_valid_r && !known(grant_skid.tag)) tags_known = 1'b0;
    if (engine.done_skid.out_valid_r && !known(done_out.tag)) tags_known = 1'b0;
    if (engine.done_skid.skid_valid_r && !known(done_skid.tag)) tags_known = 1'b0;
    if (engine.timeout_skid.out_valid_r && !known(timeout_out.tag)) tags_known = 1'b0;
    if (engine.timeout_skid.skid_valid_r && !known(timeout_skid.tag)) tags_known = 1'b0;
    if (engine.slot_skid.out_valid_r && !known(slot_out.tag)) tags_known = 1'b0;
    if (engine.slot_skid.skid_valid_r && !known(slot_skid.tag)) tags_known = 1'b0;
    if (engine.result_skid.out_valid_r && !known(result_out.tag)) tags_known = 1'b0;
    if (engine.result_skid.skid_valid_r && !known(result_skid.tag)) tags_known = 1'b0;
    for (int k = 0; k < 3; k++) if (stage_valid[k] && !known(stage_event[k].tag)) tags_known = 1'b0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (listed(
              i,
              int'(engine.slot_grants.g_flops.rd_ptr_r),
              int'(engine.slot_grants.count_r),
              NUM_SLOTS
          ) && !known(
              slot_grant_entry[i].tag
          ))
        tags_known = 1'b0;
      if (listed(
              i,
              int'(engine.dispatches.g_flops.rd_ptr_r),
              int'(engine.dispatches.count_r),
              NUM_SLOTS
          ) && !known(
              dispatch_entry[i].tag
          ))
        tags_known = 1'b0;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (listed(
              i, int'(engine.slot_requests.g_flops.rd_ptr_r), int'(engine.slot_requests.count_r), 4
          ) && !known(
              slot_request_entry[i].tag
          ))
        tags_known = 1'b0;
      if (listed(
              i, int'(engine.completions.g_flops.rd_ptr_r), int'(engine.completions.count_r), 4
          ) && !known(
              cpl_entry[i].tag
          ))
        tags_known = 1'b0;
    end
  end

  // queue and skid bookkeeping
  always_comb begin
    if (i_rst_n && !first_r) begin
      h_tags_known : assert (tags_known);
      h_slot_grants :
      assert (int'(engine.slot_grants.count_r) <= NUM_SLOTS &&
          engine.slot_grants.push_ready_r == (int'(engine.slot_grants.count_r) != NUM_SLOTS) &&
          engine.slot_grants.pop_valid_r == (engine.slot_grants.count_r != '0) &&
          int'(engine.slot_grants.g_flops.wr_ptr_r) == (int'(engine.slot_grants.g_flops.rd_ptr_r)
          + int'(engine.slot_grants.count_r)) % NUM_SLOTS);
      h_dispatches :
      assert (int'(engine.dispatches.count_r) <= NUM_SLOTS &&
          engine.dispatches.push_ready_r == (int'(engine.dispatches.count_r) != NUM_SLOTS) &&
          engine.dispatches.pop_valid_r == (engine.dispatches.count_r != '0) &&
          int'(engine.dispatches.g_flops.wr_ptr_r) == (int'(engine.dispatches.g_flops.rd_ptr_r)
          + int'(engine.dispatches.count_r)) % NUM_SLOTS);
      h_slot_requests :
      assert (int'(engine.slot_requests.count_r) <= QUEUE_DEPTH &&
          engine.slot_requests.push_ready_r == (int'(engine.slot_requests.count_r) != QUEUE_DEPTH) &&
          engine.slot_requests.pop_valid_r == (engine.slot_requests.count_r != '0) &&
          int'(engine.slot_requests.g_flops.wr_ptr_r) ==
          (int'(engine.slot_requests.g_flops.rd_ptr_r) + int'(engine.slot_requests.count_r)) % QUEUE_DEPTH);
      h_completions :
      assert (int'(engine.completions.count_r) <= QUEUE_DEPTH &&
          engine.completions.push_ready_r == (int'(engine.completions.count_r) != QUEUE_DEPTH) &&
          engine.completions.pop_valid_r == (engine.completions.count_r != '0) &&
          int'(engine.completions.g_flops.wr_ptr_r) ==
          (int'(engine.completions.g_flops.rd_ptr_r) + int'(engine.completions.count_r)) % QUEUE_DEPTH);
      h_skids :
      assert ((!engine.job_skid.skid_valid_r || engine.job_skid.out_valid_r) &&
          (!engine.grant_skid.skid_valid_r || engine.grant_skid.out_valid_r) &&
          (!engine.done_skid.skid_valid_r || engine.done_skid.out_valid_r) &&
          (!engine.timeout_skid.skid_valid_r || engine.timeout_skid.out_valid_r) &&
          (!engine.slot_skid.skid_valid_r || engine.slot_skid.out_valid_r) &&
          (!engine.result_skid.skid_valid_r || engine.result_skid.out_valid_r));
    end
  end

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_job
    always_comb begin
      if (i_rst_n && !first_r) begin
        h_idle :
        assert (props.active_r[t] || (job_tokens[t] == 0 && die_tokens[t] == 0 &&
            sense_tokens[t][0] == 0 && sense_tokens[t][1] == 0 && move_tokens[t][0] == 0 &&
            move_tokens[t][1] == 0 && slot_tokens[t] == 0 && decode_tokens[t] == 0 &&
            cpl_tokens[t] == 0));
        h_one_stage : assert (stage_events[t] <= 1);
        h_cpl_passes : assert (cpl_passes_ok[t]);
        if (props.active_r[t] && job_tokens[t] != 0) begin
          h_job_only :
          assert (job_tokens[t] == 1 && die_tokens[t] == 0 &&
              sense_tokens[t][0] == 0 && sense_tokens[t][1] == 0 && move_tokens[t][0] == 0 &&
              move_tokens[t][1] == 0 && slot_tokens[t] == 0 && decode_tokens[t] == 0 &&
              cpl_tokens[t] == 0 && props.started_r[t] == '0 && props.passes_r[t] != '0 &&
              int'(props.passes_r[t]) <= MAX_PASSES && job_passes_ok[t]);
        end
        if (props.active_r[t] && job_tokens[t] == 0) begin
          h_passes :
          assert (latest[t].passes == props.passes_r[t] && latest[t].passes != '0 &&
              int'(latest[t].passes) <= MAX_PASSES && latest[t].pass < latest[t].passes &&
              int'(props.started_r[t]) + int'(w_wait[t]) == int'(latest[t].pass) + 1);
          h_tokens :
          assert (
              die_tokens[t] == int'(latest[t].state == JOB_WAIT_DIES) &&
              slot_tokens[t] == int'(latest[t].state == JOB_WAIT_SLOT) &&
              decode_tokens[t] == int'(latest[t].state == JOB_DECODE) &&
              cpl_tokens[t] == int'(latest[t].state == JOB_IDLE) &&
              sense_tokens[t][0] == int'(latest[t].state == JOB_SENSE &&
              latest[t].replica[0].state == REPLICA_SENSING) &&
              sense_tokens[t][1] == int'(latest[t].state == JOB_SENSE &&
              latest[t].replica[1].state == REPLICA_SENSING) &&
              move_tokens[t][0] == int'(latest[t].state == JOB_TRANSFER &&
              latest[t].replica[0].state == REPLICA_TRANSFERRING) &&
              move_tokens[t][1] == int'(latest[t].state == JOB_TRANSFER &&
              latest[t].replica[1].state == REPLICA_TRANSFERRING));
          h_replicas : assert (replicas_fit(latest[t]));
          if (engine.s1_valid_r && int'(engine.s1_event_r.tag) == t) begin
            h_read_stage : assert (engine.s1_ctx == latest[t]);
          end
          if (engine.s2_valid_r && int'(engine.s2_event_r.tag) == t) begin
            h_prepare_stage : assert (engine.s2_ctx_r == latest[t]);
          end
          if (engine.s3_valid_r && int'(engine.s3_r.event_data.tag) == t) begin
            h_decide_stage :
            assert (engine.s3_r.ctx.state == latest[t].state &&
                engine.s3_r.ctx.pass == latest[t].pass &&
                engine.s3_r.ctx.passes == latest[t].passes &&
                engine.s3_r.ctx.excluded == latest[t].excluded);
          end
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (i_rst_n && !first_r) begin
      c_second_pass : cover (wait_valid && props.started_r[wait_data.tag[0]] == 4'd1);
      c_completion : cover (cpl_valid);
    end
  end

endmodule
