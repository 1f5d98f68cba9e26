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

endpackage
