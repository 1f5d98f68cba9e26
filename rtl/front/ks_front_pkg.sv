package ks_front_pkg;

  import ks_pkg::*;

  localparam int RING_INDEX_W = 12;
  localparam int RING_SIZE_W = 4;
  localparam logic [RING_SIZE_W-1:0] RING_LOG2_MIN = 4'd1;
  localparam logic [RING_SIZE_W-1:0] RING_LOG2_MAX = 4'd12;
  localparam int CAUSE_W = 4;

  typedef logic [RING_INDEX_W-1:0] ring_index_t;
  typedef logic [RING_SIZE_W-1:0] ring_size_t;
  typedef logic [CAUSE_W-1:0] cause_t;

  // reject causes, in the order the checks run
  localparam cause_t CAUSE_NONE = 4'd0;
  localparam cause_t CAUSE_TAG_RANGE = 4'd1;
  localparam cause_t CAUSE_TAG_BUSY = 4'd2;
  localparam cause_t CAUSE_CODE = 4'd3;
  localparam cause_t CAUSE_PASSES = 4'd4;
  localparam cause_t CAUSE_RECIPE = 4'd5;
  localparam cause_t CAUSE_LOCATOR = 4'd6;
  localparam cause_t CAUSE_SAME_CHANNEL = 4'd7;
  localparam cause_t CAUSE_DEST_ALIGN = 4'd8;

  // register offsets of region 0x0
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_FETCH_ERR_INDEX = 12'h018;
  localparam logic [11:0] REG_HALT_CLEAR = 12'h01C;
  localparam logic [11:0] REG_SQ_BASE_LO = 12'h020;
  localparam logic [11:0] REG_SQ_BASE_HI = 12'h024;
  localparam logic [11:0] REG_SQ_SIZE = 12'h028;
  localparam logic [11:0] REG_SQ_TAIL = 12'h02C;
  localparam logic [11:0] REG_SQ_HEAD = 12'h030;
  localparam logic [11:0] REG_CQ_BASE_LO = 12'h040;
  localparam logic [11:0] REG_CQ_BASE_HI = 12'h044;
  localparam logic [11:0] REG_CQ_SIZE = 12'h048;
  localparam logic [11:0] REG_CQ_HEAD = 12'h04C;
  localparam logic [11:0] REG_CQ_TAIL = 12'h050;
  localparam logic [11:0] REG_CQ_PHASE = 12'h054;
  localparam logic [11:0] REG_ITER_DEFAULT = 12'h060;
  localparam logic [11:0] REG_ITER_MAX = 12'h064;
  localparam logic [11:0] REG_TIMEOUT = 12'h068;
  localparam logic [11:0] REG_ERASED_THRESHOLD = 12'h070;
  localparam logic [11:0] REG_GARBAGE_THRESHOLD = 12'h074;
  localparam logic [11:0] REG_WEIGHT_THRESHOLD1 = 12'h078;
  localparam logic [11:0] REG_WEIGHT_THRESHOLD2 = 12'h07C;
  localparam logic [11:0] REG_WEIGHT_THRESHOLD3 = 12'h080;
  localparam logic [11:0] REG_JOBS_ACCEPTED = 12'h090;
  localparam logic [11:0] REG_JOBS_REJECTED = 12'h094;
  localparam logic [11:0] REG_JOBS_COMPLETED = 12'h098;

  localparam logic [31:0] BLOCK_ID = 32'h4B53_0100;

  // interrupt status bits
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_FETCH_ERROR = 1;
  localparam int IRQ_COMPLETION_ERROR = 2;
  localparam int IRQ_CODE_COMMIT = 3;
  localparam int IRQ_CALIBRATION = 4;
  localparam int IRQ_BITS = 5;

  // register reset values
  localparam ring_size_t RING_SIZE_RESET = 4'd6;
  localparam iter_t ITER_DEFAULT_RESET = 6'd8;
  localparam iter_t ITER_MAX_RESET = 6'd32;
  localparam logic [31:0] TIMEOUT_RESET = 32'd600000;
  localparam logic [31:0] TIMEOUT_MIN = 32'd64;
  localparam zcount_t ERASED_THRESHOLD_RESET = 16'd368;
  localparam sweight_t GARBAGE_THRESHOLD_RESET = 13'd1900;
  localparam sweight_t WEIGHT_THRESHOLD1_RESET = 13'd160;
  localparam sweight_t WEIGHT_THRESHOLD2_RESET = 13'd256;
  localparam sweight_t WEIGHT_THRESHOLD3_RESET = 13'd320;

  // descriptor fields as read from its first beat
  typedef struct packed {
    logic [15:0] tag;
    logic [7:0]  code;
    logic [7:0]  recipe;
    logic [7:0]  passes;
    logic [7:0]  iterations;
    locator_t    locator_a;
    locator_t    locator_b;
    addr_t       dest;
  } descriptor_t;

  // completion entry fields before they are laid out in a beat
  typedef struct packed {
    logic [15:0]        tag;
    status_e            status;
    cause_t             cause;
    logic [PASS_W-1:0]  passes;
    logic [7:0]         iterations;
    logic [1:0]         excluded;
    sweight_t           sweight_a;
    sweight_t           sweight_b;
    logic [FLAGS_W-1:0] flags;
    zcount_t            zcount_a;
    zcount_t            zcount_b;
  } record_t;

  // an entry with its ring place, kept until its write is answered
  typedef struct packed {
    record_t     entry;
    ring_index_t index;
    logic        phase;
  } posted_t;

  function automatic locator_t beat_locator(input logic [47:0] bytes);
    return '{channel: bytes[7:0], die: bytes[15:8], block: bytes[31:16], page: bytes[47:32]};
  endfunction

  function automatic logic [HOST_DATA_W-1:0] entry_beat(input record_t entry, input logic phase);
    logic [HOST_DATA_W-1:0] beat;
    beat = '0;
    beat[15:0] = entry.tag;
    beat[23:16] = 8'(entry.status);
    beat[24] = phase;
    beat[39:32] = 8'(entry.cause);
    beat[47:40] = 8'(entry.passes);
    beat[55:48] = entry.iterations;
    beat[57:56] = entry.excluded;
    beat[79:64] = 16'(entry.sweight_a);
    beat[95:80] = 16'(entry.sweight_b);
    beat[111:96] = entry.flags;
    beat[127:112] = entry.zcount_a;
    beat[143:128] = entry.zcount_b;
    return beat;
  endfunction

  function automatic ring_index_t ring_mask(input ring_size_t size);
    return ring_index_t'((1 << size) - 1);
  endfunction

endpackage
