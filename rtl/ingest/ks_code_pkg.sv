package ks_code_pkg;
  import ks_pkg::*;

  // Three entries share a RAM word, which fits the 2048 x 39 macro exactly. Each version owns
  // 256 words, of which 214 hold its 640 entries.
  localparam int ENTRIES_PER_WORD = 3;
  localparam int LANE_W = 2;
  localparam int WORD_W = 8;
  localparam int SLOT_SEL_W = $clog2(NUM_CODES * NUM_VERSIONS);
  localparam int WORD_ADDR_W = SLOT_SEL_W + WORD_W;
  localparam int WORDS = 1 << WORD_ADDR_W;
  localparam int VIEW_ENTRY_W = $bits(column_entry_t);
  localparam int SCHED_ENTRY_W = $bits(sched_entry_t);
  localparam int VIEW_WORD_W = ENTRIES_PER_WORD * VIEW_ENTRY_W;
  localparam int SCHED_WORD_W = 78;
  localparam int COUNT_FIELD_W = 10;
  localparam int IMAGE_ADDR_W = 12;

  // commit results
  localparam logic [3:0] COMMIT_OK = 4'd0;
  localparam logic [3:0] COMMIT_MB = 4'd2;
  localparam logic [3:0] COMMIT_NB = 4'd3;
  localparam logic [3:0] COMMIT_COUNT = 4'd4;
  localparam logic [3:0] COMMIT_COLUMN = 4'd5;
  localparam logic [3:0] COMMIT_LAYER = 4'd6;
  localparam logic [3:0] COMMIT_SHIFT = 4'd7;
  localparam logic [3:0] COMMIT_RANGE = 4'd8;

  // index / 3 by a constant multiply, exact for indices below 1,536
  function automatic logic [WORD_W-1:0] entry_word(input logic [CIRC_W-1:0] index);
    logic [CIRC_W+11-1:0] product;
    product = (CIRC_W + 11)'(index) * (CIRC_W + 11)'(683);
    return WORD_W'(product >> 11);
  endfunction

  function automatic logic [LANE_W-1:0] entry_lane(input logic [CIRC_W-1:0] index);
    logic [CIRC_W-1:0] base;
    base = CIRC_W'(entry_word(index)) * CIRC_W'(ENTRIES_PER_WORD);
    return LANE_W'(index - base);
  endfunction

  // entry of a RAM word; lane 3 never occurs and reads as lane 2
  function automatic column_entry_t view_lane(input logic [VIEW_WORD_W-1:0] word,
                                              input logic [LANE_W-1:0] lane);
    case (lane)
      2'd0: return word[0+:VIEW_ENTRY_W];
      2'd1: return word[VIEW_ENTRY_W+:VIEW_ENTRY_W];
      default: return word[2*VIEW_ENTRY_W+:VIEW_ENTRY_W];
    endcase
  endfunction

  function automatic sched_entry_t sched_lane(input logic [SCHED_WORD_W-1:0] word,
                                              input logic [LANE_W-1:0] lane);
    logic pad_unused;
    pad_unused = ^word[SCHED_WORD_W-1:ENTRIES_PER_WORD*SCHED_ENTRY_W];
    case (lane)
      2'd0: return word[0+:SCHED_ENTRY_W];
      2'd1: return word[SCHED_ENTRY_W+:SCHED_ENTRY_W];
      default: return word[2*SCHED_ENTRY_W+:SCHED_ENTRY_W];
    endcase
  endfunction

endpackage
