package ks_mapper_pkg;

  import ks_pkg::*;

  localparam int PATTERNS = 8;
  localparam int PATTERN_W = 3;

  typedef entry_t [PATTERNS-1:0] llr_table_t;

  // table reset value, pattern 0 in the lowest entry
  localparam llr_table_t DEFAULT_TABLE = llr_table_t'({
    -7'sd12, 7'sd0, -7'sd3, 7'sd3, -7'sd3, 7'sd3, 7'sd0, 7'sd12
  });

  // register offsets in region 0x2, word addresses
  localparam logic [9:0] REG_LOCK = 10'h000;
  localparam logic [9:0] REG_CLASS = 10'h001;
  localparam logic [9:0] REG_DATA0 = 10'h002;
  localparam logic [9:0] REG_DATA1 = 10'h003;
  localparam logic [9:0] REG_SWAP = 10'h004;
  localparam logic [9:0] REG_STATUS = 10'h005;
  localparam logic [9:0] REG_READ_SELECT = 10'h008;
  localparam logic [9:0] REG_READ0 = 10'h009;
  localparam logic [9:0] REG_READ1 = 10'h00A;

  // replica weight by shift-add on the magnitude, rounding toward zero
  function automatic entry_t weigh(input entry_t entry, input weight_t weight);
    logic [ENTRY_W-1:0] magnitude;
    logic [ENTRY_W-1:0] scaled;
    magnitude = unsigned'(entry[ENTRY_W-1] ? -entry : entry);
    case (weight)
      WEIGHT_HALF: scaled = magnitude >> 1;
      WEIGHT_THREE_QUARTER: scaled = (magnitude >> 1) + (magnitude >> 2);
      WEIGHT_ONE: scaled = magnitude;
      default: scaled = '0;
    endcase
    return entry[ENTRY_W-1] ? entry_t'(-scaled) : entry_t'(scaled);
  endfunction

endpackage
