module ks_wb_crc
  import ks_wb_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic              i_start_half,
    input  logic              i_beat_valid,
    input  logic              i_beat_last,
    input  logic [BEAT_W-1:0] i_beat,
    output logic              o_done,
    output logic              o_match
);

  logic             group_valid_r;
  logic             group_last_r;
  logic [CRC_W-1:0] group_r       [CRC_GROUPS];
  logic [CRC_W-1:0] group_nxt     [CRC_GROUPS];
  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  logic             done_r;

  // data part of the beat, one XOR tree per group and register bit
  always_comb begin
    for (int g = 0; g < CRC_GROUPS; g++) begin
      for (int i = 0; i < CRC_W; i++)
      group_nxt[g][i] = ^(i_beat[g*GROUP_W+:GROUP_W] & CRC_DATA_MATRIX[i][g*GROUP_W+:GROUP_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
      group_last_r  <= 1'b0;
    end else begin
      group_valid_r <= i_beat_valid;
      group_last_r  <= i_beat_valid && i_beat_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) group_r <= group_nxt;
  end

  // register update, 256 bits a beat
  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      crc_nxt[i] = ^(crc_r & CRC_STATE_MATRIX[i]);
      for (int g = 0; g < CRC_GROUPS; g++) crc_nxt[i] ^= group_r[g][i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r  <= CRC_INIT;
      done_r <= 1'b0;
    end else begin
      if (i_start) crc_r <= i_start_half ? CRC_HALF_INIT : CRC_INIT;
      else if (group_valid_r) crc_r <= crc_nxt;
      done_r <= group_last_r;
    end
  end

  assign o_done  = done_r;
  assign o_match = crc_r == CRC_RESIDUE;

`ifndef SYNTHESIS
  a_start_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !group_valid_r && !i_beat_valid);
`endif

endmodule
