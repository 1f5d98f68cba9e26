package ks_wb_pkg;

  import ks_pkg::*;

  localparam int CRC_W = 32;
  localparam int BEAT_W = HOST_DATA_W;
  localparam int HALF_W = BEAT_W / 2;
  localparam int STRB_W = BEAT_W / 8;
  localparam int CRC_GROUPS = 4;
  localparam int GROUP_W = BEAT_W / CRC_GROUPS;
  localparam int BEAT_COUNT_W = COL_W;
  localparam logic [BEAT_COUNT_W-1:0] BURST_MAX = 16;
  localparam logic [BEAT_COUNT_W-1:0] PAGE_BEATS = BEAT_COUNT_W'(4096 / STRB_W);

  localparam logic [CRC_W-1:0] CRC_POLY = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // The register after a whole word that ends in its own correct CRC, before the final XOR.
  localparam logic [CRC_W-1:0] CRC_RESIDUE = 32'hB798_B438;

  typedef logic [CRC_W-1:0][BEAT_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;

  // one reflected step on a zero input bit, and its inverse
  function automatic logic [CRC_W-1:0] zero_step(input logic [CRC_W-1:0] crc);
    return (crc >> 1) ^ (crc[0] ? CRC_POLY : '0);
  endfunction

  function automatic logic [CRC_W-1:0] zero_unstep(input logic [CRC_W-1:0] crc);
    return {crc[CRC_W-2:0] ^ (crc[CRC_W-1] ? CRC_POLY[CRC_W-2:0] : '0), crc[CRC_W-1]};
  endfunction

  // data bit j of a beat, entering at step j, leaves the polynomial shifted by the bits after it
  function automatic data_matrix_t crc_data_matrix();
    data_matrix_t matrix;
    logic [CRC_W-1:0] column;
    column = CRC_POLY;
    for (int j = BEAT_W - 1; j >= 0; j--) begin
      for (int i = 0; i < CRC_W; i++) matrix[i][j] = column[i];
      column = zero_step(column);
    end
    return matrix;
  endfunction

  function automatic state_matrix_t crc_state_matrix();
    state_matrix_t matrix;
    for (int k = 0; k < CRC_W; k++) begin
      logic [CRC_W-1:0] column;
      column = '0;
      column[k] = 1'b1;
      for (int step = 0; step < BEAT_W; step++) column = zero_step(column);
      for (int i = 0; i < CRC_W; i++) matrix[i][k] = column[i];
    end
    return matrix;
  endfunction

  // the register value that a leading half beat of zeros turns into CRC_INIT
  function automatic logic [CRC_W-1:0] crc_half_init();
    logic [CRC_W-1:0] crc;
    crc = CRC_INIT;
    for (int step = 0; step < HALF_W; step++) crc = zero_unstep(crc);
    return crc;
  endfunction

  localparam data_matrix_t CRC_DATA_MATRIX = crc_data_matrix();
  localparam state_matrix_t CRC_STATE_MATRIX = crc_state_matrix();
  localparam logic [CRC_W-1:0] CRC_HALF_INIT = crc_half_init();

  // one data burst, for the data side of the engine
  typedef struct packed {
    logic [4:0] beats;
    logic       partial_last;
  } burst_t;

endpackage
