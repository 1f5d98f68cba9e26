package ks_seq_pkg;

  import ks_pkg::*;

  // die and request table indices
  typedef logic [DIE_W-1:0] die_t;

  typedef enum logic [2:0] {
    JOB_IDLE      = 3'd0,
    JOB_WAIT_DIES = 3'd1,
    JOB_SENSE     = 3'd2,
    JOB_WAIT_SLOT = 3'd3,
    JOB_TRANSFER  = 3'd4,
    JOB_DECODE    = 3'd5
  } job_state_e;

  typedef enum logic [2:0] {
    REPLICA_IDLE         = 3'd0,
    REPLICA_SENSING      = 3'd1,
    REPLICA_SENSED       = 3'd2,
    REPLICA_TRANSFERRING = 3'd3,
    REPLICA_DELIVERED    = 3'd4,
    REPLICA_FAILED       = 3'd5
  } replica_state_e;

  typedef struct packed {
    replica_state_e state;
    sweight_t       sweight;
    zcount_t        zcount;
  } replica_ctx_t;

  // recipe table entry, bit 24 of RECIPE_DATA
  typedef struct packed {
    logic     relative;
    offsets_t offsets;
  } recipe_entry_t;

  // job context, one RAM word per tag
  typedef struct packed {
    job_state_e          state;
    logic [PASS_W-1:0]   pass;
    logic [PASS_W-1:0]   passes;
    code_id_t            code;
    version_t            version;
    locator_t            locator_a;
    locator_t            locator_b;
    logic [RECIPE_W-1:0] recipe;
    iter_t               budget;
    addr_t               dest;
    replica_ctx_t [1:0]  replica;
    slot_t               slot;
    gen_t                gen;
    logic [FLAGS_W-1:0]  flags;
    logic [1:0]          excluded;
    iter_t               iterations;
    sense_record_t [1:0] record;
  } job_ctx_t;

  typedef enum logic [2:0] {
    EVENT_JOB     = 3'd0,
    EVENT_DIES    = 3'd1,
    EVENT_FLASH   = 3'd2,
    EVENT_TIMEOUT = 3'd3,
    EVENT_SLOT    = 3'd4,
    EVENT_RESULT  = 3'd5
  } event_kind_e;

  // settled flash request: sense response, transfer failure or packet end
  typedef struct packed {
    tag_t           tag;
    logic           replica;
    req_kind_e      kind;
    logic           report;
    logic           fail;
    packet_status_e packet;
    sweight_t       sweight;
    zcount_t        zcount;
  } flash_done_t;

  typedef struct packed {
    tag_t      tag;
    logic      replica;
    req_kind_e kind;
  } timeout_t;

  typedef struct packed {
    tag_t       tag;
    logic [1:0] blocked;
  } die_grant_t;

  typedef struct packed {
    tag_t tag;
    die_t die_a;
    die_t die_b;
  } die_wait_t;

  typedef struct packed {
    event_kind_e  kind;
    tag_t         tag;
    job_t         job;
    logic [1:0]   blocked;
    flash_done_t  flash;
    slot_grant_t  slot;
    pass_result_t result;
  } seq_event_t;

  // request as queued by the engine, before its sequence count is known
  typedef struct packed {
    tag_t      tag;
    req_kind_e kind;
    logic      replica;
    locator_t  locator;
    offsets_t  offsets;
    xfer_id_t  xfer;
  } flash_cmd_t;

  // request table entry, one per tag and replica
  typedef struct packed {
    req_kind_e        kind;
    logic [SEQ_W-1:0] seq;
    die_t             die;
    slot_t            slot;
    gen_t             gen;
  } request_entry_t;

  typedef struct packed {
    tag_t      tag;
    logic      replica;
    req_kind_e kind;
  } die_owner_t;

  function automatic offset_t sat8(input offset_t a, input offset_t b);
    logic signed [8:0] sum;
    sum = 9'(a) + 9'(b);
    if (sum > 9'sd127) return 8'sd127;
    if (sum < -9'sd128) return -8'sd128;
    return offset_t'(sum[7:0]);
  endfunction

  // offsets of a sense from its entry and the tracked offset of the replica's class
  function automatic offsets_t sense_offsets(input recipe_entry_t entry, input logic first_pass,
                                             input logic enable, input offset_t tracked);
    offsets_t offsets;
    offsets = first_pass ? '0 : entry.offsets;
    if (enable && first_pass) begin
      offsets = '{hard: tracked, strobe1: tracked, strobe2: tracked};
    end else if (enable && entry.relative) begin
      offsets.hard    = sat8(entry.offsets.hard, tracked);
      offsets.strobe1 = sat8(entry.offsets.strobe1, tracked);
      offsets.strobe2 = sat8(entry.offsets.strobe2, tracked);
    end
    return offsets;
  endfunction

  function automatic sense_record_t sense_record(input offsets_t offsets);
    sense_record_t record;
    record.hard  = offsets.hard;
    record.level = offsets.hard == offsets.strobe1 && offsets.hard == offsets.strobe2;
    return record;
  endfunction

  function automatic die_t die_index(input logic [3:0] channel, input logic [2:0] die);
    return {channel, die};
  endfunction

endpackage
