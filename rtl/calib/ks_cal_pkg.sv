package ks_cal_pkg;

  import ks_pkg::*;
  import ks_mapper_pkg::*;

  // counts of a class, bin 2 x pattern + decoded bit
  localparam int BINS = 2 * PATTERNS;
  localparam int BIN_W = $clog2(BINS);
  localparam int COUNT_W = 32;
  localparam int TOTAL_W = COUNT_W + BIN_W;
  localparam int FRAME_COUNT_W = 17;
  localparam int GROUPS = 8;
  localparam int GROUP_LANES = LANES / GROUPS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_LANES + 1);
  localparam int COLUMN_COUNT_W = $clog2(LANES + 1);
  localparam int SINCE_W = 16;
  localparam int SCALE_W = 8;
  localparam int LOG_W = 9;

  typedef logic [COUNT_W-1:0] count_t;
  typedef count_t [BINS-1:0] count_row_t;
  typedef logic [FRAME_COUNT_W-1:0] frame_count_t;
  typedef frame_count_t [BINS-1:0] frame_row_t;

  // register offsets in region 0x4, word addresses
  localparam logic [9:0] REG_CAL_CTRL = 10'h000;
  localparam logic [9:0] REG_CAL_MIN_COUNT = 10'h001;
  localparam logic [9:0] REG_CAL_SCALE = 10'h002;
  localparam logic [9:0] REG_CAL_THRESHOLD = 10'h003;
  localparam logic [9:0] REG_CAL_STATUS = 10'h004;
  localparam logic [9:0] REG_CAL_COUNT_SELECT = 10'h005;
  localparam logic [9:0] REG_CAL_COUNT = 10'h006;
  localparam logic [9:0] REG_CAL_FRAMES = 10'h007;

  localparam logic [9:0] REG_TRACK_CTRL = 10'h008;
  localparam logic [9:0] REG_TRACK_MIN_COUNT = 10'h009;
  localparam logic [9:0] REG_TRACK_GAIN = 10'h00A;
  localparam logic [9:0] REG_TRACK_DEAD_BAND = 10'h00B;
  localparam logic [9:0] REG_TRACK_STEP_MAX = 10'h00C;
  localparam logic [9:0] REG_TRACK_LIMIT = 10'h00D;
  localparam logic [9:0] REG_TRACK_MOVES = 10'h00E;
  localparam logic [9:0] REG_TRACK_SELECT = 10'h00F;
  localparam logic [9:0] REG_TRACK_LOW = 10'h010;
  localparam logic [9:0] REG_TRACK_HIGH = 10'h011;
  localparam logic [9:0] REG_TRACK_STATE = 10'h012;
  localparam logic [9:0] REG_TRACK_OFFSET = 10'h020;

  localparam logic [COUNT_W-1:0] MIN_COUNT_RESET = 32'd4096;
  localparam logic [SCALE_W-1:0] SCALE_RESET = 8'd6;

  localparam entry_t ENTRY_MAX = 7'sd63;

  // threshold tracking
  localparam int TRACK_W = 24;
  localparam int TRACK_GAIN_W = 8;
  localparam int TRACK_BAND_W = 8;
  localparam int TRACK_STEP_W = 7;
  localparam int TRACK_LOG_W = 8;
  localparam int TRACK_GAIN_SHIFT = 5;

  typedef logic [TRACK_W-1:0] track_count_t;

  localparam track_count_t TRACK_MIN_COUNT_RESET = 24'd4096;
  localparam logic [TRACK_GAIN_W-1:0] TRACK_GAIN_RESET = 8'd16;
  localparam logic [TRACK_BAND_W-1:0] TRACK_DEAD_BAND_RESET = 8'd2;
  localparam logic [TRACK_STEP_W-1:0] TRACK_STEP_MAX_RESET = 7'd16;
  localparam logic [TRACK_STEP_W-1:0] TRACK_LIMIT_RESET = 7'd64;

  // bins of the weak bands either side of the hard threshold
  localparam int BIN_LOW_UPPER = 2 * 5 + 0;
  localparam int BIN_LOW_LOWER = 2 * 2 + 1;
  localparam int BIN_HIGH_UPPER = 2 * 4 + 1;
  localparam int BIN_HIGH_LOWER = 2 * 3 + 0;

  // eighths of log2 by the leading one, 8e plus the three bits below it
  function automatic logic [LOG_W-1:0] log_approx(input logic [COUNT_W:0] x);
    logic [5:0] exponent;
    logic [COUNT_W+3:0] padded;
    exponent = '0;
    for (int k = 0; k <= COUNT_W; k++) if (x[k]) exponent = 6'(k);
    padded = {x, 3'b000};
    return {exponent, padded[exponent+:3]};
  endfunction

  // the same leading-one logarithm of x itself, x at least 1
  function automatic logic [TRACK_LOG_W-1:0] track_log(input track_count_t x);
    logic [4:0] exponent;
    logic [TRACK_W+2:0] padded;
    exponent = '0;
    for (int k = 0; k < TRACK_W; k++) if (x[k]) exponent = 5'(unsigned'(k));
    padded = {x, 3'b000};
    return {exponent, padded[exponent+:3]};
  endfunction

endpackage
