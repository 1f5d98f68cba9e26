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

  // register offsets of region 0x0, word addresses
  localparam logic [9:0] REG_ID = 10'h000;
  localparam logic [9:0] REG_BUILD = 10'h001;
  localparam logic [9:0] REG_CTRL = 10'h002;
  localparam logic [9:0] REG_STATUS = 10'h003;
  localparam logic [9:0] REG_IRQ_STATUS = 10'h004;
  localparam logic [9:0] REG_IRQ_ENABLE = 10'h005;
  localparam logic [9:0] REG_FETCH_ERR_INDEX = 10'h006;
  localparam logic [9:0] REG_HALT_CLEAR = 10'h007;
  localparam logic [9:0] REG_SQ_BASE_LO = 10'h008;
  localparam logic [9:0] REG_SQ_BASE_HI = 10'h009;
  localparam logic [9:0] REG_SQ_SIZE = 10'h00A;
  localparam logic [9:0] REG_SQ_TAIL = 10'h00B;
  localparam logic [9:0] REG_SQ_HEAD = 10'h00C;
  localparam logic [9:0] REG_CQ_BASE_LO = 10'h010;
  localparam logic [9:0] REG_CQ_BASE_HI = 10'h011;
  localparam logic [9:0] REG_CQ_SIZE = 10'h012;
  localparam logic [9:0] REG_CQ_HEAD = 10'h013;
  localparam logic [9:0] REG_CQ_TAIL = 10'h014;
  localparam logic [9:0] REG_CQ_PHASE = 10'h015;
  localparam logic [9:0] REG_ITER_DEFAULT = 10'h018;
  localparam logic [9:0] REG_ITER_MAX = 10'h019;
  localparam logic [9:0] REG_TIMEOUT = 10'h01A;
  localparam logic [9:0] REG_ERASED_THRESHOLD = 10'h01C;
  localparam logic [9:0] REG_GARBAGE_THRESHOLD = 10'h01D;
  localparam logic [9:0] REG_WEIGHT_THRESHOLD1 = 10'h01E;
  localparam logic [9:0] REG_WEIGHT_THRESHOLD2 = 10'h01F;
  localparam logic [9:0] REG_WEIGHT_THRESHOLD3 = 10'h020;
  localparam logic [9:0] REG_JOBS_ACCEPTED = 10'h024;
  localparam logic [9:0] REG_JOBS_REJECTED = 10'h025;
  localparam logic [9:0] REG_JOBS_COMPLETED = 10'h026;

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
