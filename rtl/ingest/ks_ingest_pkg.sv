package ks_ingest_pkg;
  import ks_pkg::*;

  localparam int KEY_W = 64;
  localparam logic [15:0] SEED_TAG = 16'h4B53;
  localparam int NUM_PARAMS = NUM_CODES * NUM_VERSIONS;

  // soft-buffer depth per slot, columns 0 to NB_MAX - 1 used
  localparam int SLOT_DEPTH = 256;
  localparam int SLOT_ADDR_W = $clog2(SLOT_DEPTH);

  // transfer state of one replica of a slot
  typedef enum logic [1:0] {
    XFER_OPEN      = 2'd0,
    XFER_RECEIVING = 2'd1,
    XFER_DONE      = 2'd2,
    XFER_CLOSED    = 2'd3
  } xfer_state_e;

  // answer to the first-beat check, one cycle after the request
  typedef struct packed {
    logic             pass;
    tag_t             tag;
    code_id_t         code;
    version_t         version;
    logic [KEY_W-1:0] key;
  } start_rsp_t;

  // bank write or packet end from a port
  typedef struct packed {
    xfer_id_t       xfer;
    column_t        column;
    logic           data_en;
    logic           end_packet;
    packet_status_e status;
  } write_req_t;

  // hard plane of one column, or a token that ends a packet without one
  typedef struct packed {
    logic             column;
    logic             first;
    logic             last;
    code_id_t         code;
    version_t         version;
    logic [CIRC_W:0]  circulants;
    logic             z256;
    logic [LANES-1:0] hard;
  } hard_entry_t;

  // report fields waiting for the syndrome weight
  typedef struct packed {
    logic           send;
    ingest_report_t report;
  } report_ctx_t;

  function automatic logic [KEY_W-1:0] xorshift_step(input logic [KEY_W-1:0] value);
    logic [KEY_W-1:0] x;
    x = value ^ (value << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  function automatic logic [KEY_W-1:0] locator_seed(input locator_t locator);
    return {SEED_TAG, locator.channel, locator.die, locator.block, locator.page};
  endfunction

  function automatic int unsigned param_index(input code_id_t code, input version_t version);
    return int'(code) * NUM_VERSIONS + int'(version);
  endfunction

endpackage
