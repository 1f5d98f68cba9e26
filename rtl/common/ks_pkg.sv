package ks_pkg;

  // code limits
  localparam int Z_MAX = 256;
  localparam int LANES = 256;
  localparam int MB_MAX = 16;
  localparam int NB_MAX = 160;
  localparam int CIRC_MAX = 640;
  localparam int ROW_DEG_MAX = 64;
  localparam int COL_DEG_MAX = 16;
  localparam int NUM_CODES = 4;
  localparam int NUM_VERSIONS = 2;

  // builds
  localparam int LARGE_CORES = 4;
  localparam int LARGE_TAGS = 128;
  localparam int LARGE_PORTS = 4;
  localparam int LARGE_SLOTS = 16;
  localparam int LARGE_FLASH_CREDITS = 32;
  localparam int SMALL_CORES = 1;
  localparam int SMALL_TAGS = 32;
  localparam int SMALL_PORTS = 2;
  localparam int SMALL_SLOTS = 4;
  localparam int SMALL_FLASH_CREDITS = 32;

  // largest build
  localparam int TAGS_MAX = 128;
  localparam int SLOTS_MAX = 16;
  localparam int PORTS_MAX = 4;
  localparam int CORES_MAX = 4;

  // cycles from a soft-buffer read handshake to its data-valid strobe
  localparam int SOFT_READ_LATENCY = 8;

  // flash geometry
  localparam int CHANNELS = 16;
  localparam int DIES_PER_CHANNEL = 8;
  localparam int DIES = CHANNELS * DIES_PER_CHANNEL;
  localparam int DIE_CLASSES = 32;
  localparam int RECIPES = 16;
  localparam int MAX_PASSES = 8;

  // widths
  localparam int TAG_W = $clog2(TAGS_MAX);
  localparam int SLOT_W = $clog2(SLOTS_MAX);
  localparam int PORT_W = $clog2(PORTS_MAX);
  localparam int CORE_W = $clog2(CORES_MAX);
  localparam int CODE_W = $clog2(NUM_CODES);
  localparam int VER_W = $clog2(NUM_VERSIONS);
  localparam int COL_W = $clog2(NB_MAX);
  localparam int ROW_W = $clog2(MB_MAX);
  localparam int SHIFT_W = 8;
  localparam int CIRC_W = $clog2(CIRC_MAX);
  localparam int DEG_W = $clog2(ROW_DEG_MAX);
  localparam int DIE_W = $clog2(DIES);
  localparam int CLASS_W = $clog2(DIE_CLASSES);
  localparam int RECIPE_W = $clog2(RECIPES);
  localparam int PASS_W = $clog2(MAX_PASSES + 1);
  localparam int ITER_W = 6;
  localparam int SW_W = 13;
  localparam int ZC_W = 16;
  localparam int GEN_W = 11;
  localparam int SEQ_W = 14;
  localparam int REQ_ID_W = 24;
  localparam int XFER_ID_W = 16;
  localparam int ADDR_W = 64;
  localparam int HOST_DATA_W = 256;
  localparam int HOST_ID_W = 4;
  localparam int CSR_ADDR_W = 16;
  localparam int CSR_DATA_W = 32;
  localparam int STREAM_W = 64;
  localparam int LLR_W = 7;
  localparam int POST_W = 8;
  localparam int MAG_W = 5;
  localparam int ENTRY_W = 7;
  localparam int WEIGHT_W = 2;
  localparam int PLANES = 3;
  localparam int REPLICAS = 2;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CORE_W-1:0] core_t;
  typedef logic [CODE_W-1:0] code_id_t;
  typedef logic [VER_W-1:0] version_t;
  typedef logic [COL_W-1:0] column_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [ITER_W-1:0] iter_t;
  typedef logic [SW_W-1:0] sweight_t;
  typedef logic [ZC_W-1:0] zcount_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [ENTRY_W-1:0] entry_t;

  // weight codes
  localparam weight_t WEIGHT_ZERO = 2'd0;
  localparam weight_t WEIGHT_HALF = 2'd1;
  localparam weight_t WEIGHT_THREE_QUARTER = 2'd2;
  localparam weight_t WEIGHT_ONE = 2'd3;

  typedef enum logic [2:0] {
    STATUS_CORRECTED = 3'd0,
    STATUS_CORRECTED_SINGLE = 3'd1,
    STATUS_ERASED = 3'd2,
    STATUS_UNCORRECTABLE = 3'd3,
    STATUS_REJECTED = 3'd4,
    STATUS_HOST_ERROR = 3'd5
  } status_e;

  typedef enum logic [3:0] {
    REJECT_NONE = 4'd0,
    REJECT_TAG_RANGE = 4'd1,
    REJECT_TAG_BUSY = 4'd2,
    REJECT_CODE = 4'd3,
    REJECT_PASSES = 4'd4,
    REJECT_RECIPE = 4'd5,
    REJECT_LOCATOR = 4'd6,
    REJECT_SAME_CHANNEL = 4'd7,
    REJECT_DEST_ALIGN = 4'd8
  } reject_e;

  // completion flag bits
  localparam int FLAG_TIMEOUT_A = 0;
  localparam int FLAG_TIMEOUT_B = 1;
  localparam int FLAG_PACKET_A = 2;
  localparam int FLAG_PACKET_B = 3;
  localparam int FLAG_ERASED_A = 4;
  localparam int FLAG_ERASED_B = 5;
  localparam int FLAG_CRC_FAIL = 6;
  localparam int FLAG_CALIBRATED = 7;
  localparam int FLAG_SENSE_FAIL_A = 8;
  localparam int FLAG_SENSE_FAIL_B = 9;
  localparam int FLAG_GARBAGE_A = 10;
  localparam int FLAG_GARBAGE_B = 11;
  localparam int FLAG_BLOCKED_A = 12;
  localparam int FLAG_BLOCKED_B = 13;
  localparam int FLAGS_W = 16;

  typedef enum logic {
    KIND_SENSE = 1'b0,
    KIND_TRANSFER = 1'b1
  } req_kind_e;

  typedef enum logic [1:0] {
    RESP_OK = 2'd0,
    RESP_FAIL = 2'd1
  } resp_status_e;

  typedef enum logic [1:0] {
    PACKET_OK = 2'd0,
    PACKET_SHORT = 2'd1,
    PACKET_LONG = 2'd2
  } packet_status_e;

  typedef enum logic [2:0] {
    BUFFER_FREE = 3'd0,
    BUFFER_LOADING = 3'd1,
    BUFFER_LOADED = 3'd2,
    BUFFER_DECODING = 3'd3,
    BUFFER_DONE = 3'd4
  } buffer_state_e;

  // flash locator
  typedef struct packed {
    logic [7:0]  channel;
    logic [7:0]  die;
    logic [15:0] block;
    logic [15:0] page;
  } locator_t;

  // request id: tag, kind, replica, per-tag sequence count
  typedef struct packed {
    logic [7:0]       tag;
    req_kind_e        kind;
    logic             replica;
    logic [SEQ_W-1:0] seq;
  } req_id_t;

  // transfer id carried on every stream beat
  typedef struct packed {
    slot_t  slot;
    logic   replica;
    gen_t   gen;
  } xfer_id_t;

  typedef struct packed {
    logic signed [7:0] hard;
    logic signed [7:0] strobe1;
    logic signed [7:0] strobe2;
  } offsets_t;

  // flash request port payload
  typedef struct packed {
    req_kind_e kind;
    req_id_t   id;
    locator_t  locator;
    offsets_t  offsets;
    xfer_id_t  xfer;
  } flash_req_t;

  typedef struct packed {
    req_id_t      id;
    resp_status_e status;
  } flash_resp_t;

  // code parameters of one committed version
  typedef struct packed {
    logic                valid;
    logic                z256;
    logic [ROW_W:0]      mb;
    logic [COL_W-1:0]    nb;
    logic [CIRC_W:0]     circulants;
  } code_params_t;

  // column view entry: one circulant of a column, columns in order
  typedef struct packed {
    logic   last;
    row_t   row;
    shift_t shift;
  } column_entry_t;

  // schedule entry: one circulant of a layer, layers in order
  typedef struct packed {
    logic    last;
    row_t    row;
    column_t column;
    shift_t  shift;
  } sched_entry_t;

  // accepted job, front end to sequencer
  typedef struct packed {
    tag_t                  tag;
    code_id_t              code;
    version_t              version;
    locator_t              locator_a;
    locator_t              locator_b;
    logic [RECIPE_W-1:0]   recipe;
    logic [PASS_W-1:0]     passes;
    iter_t                 budget;
    addr_t                 dest;
  } job_t;

  // completion request, sequencer to front end
  typedef struct packed {
    tag_t                tag;
    status_e             status;
    logic [PASS_W-1:0]   passes;
    logic [7:0]          iterations;
    logic [1:0]          excluded;
    sweight_t            sweight_a;
    sweight_t            sweight_b;
    zcount_t             zcount_a;
    zcount_t             zcount_b;
    logic [FLAGS_W-1:0]  flags;
  } completion_t;

  // slot request, sequencer to allocator
  typedef struct packed {
    tag_t       tag;
    code_id_t   code;
    version_t   version;
    logic [1:0] open;
    locator_t   locator_a;
    locator_t   locator_b;
  } slot_request_t;

  typedef struct packed {
    tag_t  tag;
    slot_t slot;
    gen_t  gen;
  } slot_grant_t;

  // ingest report at packet end
  typedef struct packed {
    tag_t           tag;
    slot_t          slot;
    logic           replica;
    gen_t           gen;
    packet_status_e status;
    sweight_t       sweight;
    zcount_t        zcount;
  } ingest_report_t;

  // threshold tracking
  typedef logic signed [7:0] offset_t;

  typedef struct packed {
    logic    enable;
    class_t  class_id;
    offset_t value;
  } track_change_t;

  typedef struct packed {
    logic    level;
    offset_t hard;
  } sense_record_t;

  // decode job, sequencer to dispatcher and on to the writeback
  typedef struct packed {
    tag_t          tag;
    slot_t         slot;
    code_id_t      code;
    version_t      version;
    weight_t       weight_a;
    weight_t       weight_b;
    class_t        class_a;
    class_t        class_b;
    sense_record_t record_a;
    sense_record_t record_b;
    iter_t         budget;
    addr_t         dest;
  } decode_job_t;

  // mapper load command
  typedef struct packed {
    slot_t        slot;
    core_t        core;
    logic         buffer;
    code_params_t params;
    weight_t      weight_a;
    weight_t      weight_b;
    class_t       class_a;
    class_t       class_b;
  } load_cmd_t;

  // decode start, dispatcher to core
  typedef struct packed {
    logic         buffer;
    iter_t        budget;
    code_params_t params;
  } decode_start_t;

  typedef struct packed {
    logic         buffer;
    logic         converged;
    iter_t        iterations;
  } decode_done_t;

  // pass result, writeback to sequencer
  typedef struct packed {
    tag_t  tag;
    logic  converged;
    logic  crc_ok;
    logic  host_error;
    iter_t iterations;
    logic  calibrated;
  } pass_result_t;

  // internal register bus
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] wdata;
  } csr_req_t;

  typedef struct packed {
    logic                  ack;
    logic                  error;
    logic [CSR_DATA_W-1:0] rdata;
  } csr_rsp_t;

  // register regions, address bits 15:12
  localparam logic [3:0] REGION_FRONT = 4'h0;
  localparam logic [3:0] REGION_CODE = 4'h1;
  localparam logic [3:0] REGION_MAPPER = 4'h2;
  localparam logic [3:0] REGION_SEQ = 4'h3;
  localparam logic [3:0] REGION_CALIB = 4'h4;
  localparam logic [3:0] REGION_DATAPATH = 4'h5;

  // configuration registers held by the front end
  typedef struct packed {
    logic [31:0] timeout;
    zcount_t     erased_threshold;
    sweight_t    garbage_threshold;
    sweight_t    weight_threshold1;
    sweight_t    weight_threshold2;
    sweight_t    weight_threshold3;
  } config_t;

  // host master client channels
  typedef struct packed {
    addr_t      addr;
    logic [7:0] len;
  } axi_addr_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0]   data;
    logic [HOST_DATA_W/8-1:0] strb;
    logic                     last;
  } axi_wdata_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } axi_rdata_t;

endpackage
