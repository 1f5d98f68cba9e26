module ks_soft_slot
  import ks_pkg::*;
  import ks_ingest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read of this slot, from the group's copy of the read stage
    input logic                   i_read,
    input logic [SLOT_ADDR_W-1:0] i_read_addr,

    // write channel, with this slot's bit of the channel's one-hot slot
    input logic                   i_channel_write,
    input logic                   i_channel_replica,
    input logic [SLOT_ADDR_W-1:0] i_channel_addr,
    input logic [      LANES-1:0] i_channel_data   [PLANES],

    // read word, valid in the cycle after the macro read
    output logic             o_rd_valid,
    output logic [LANES-1:0] o_rd_data [REPLICAS][PLANES],

    output logic o_write_busy
);

  // macro controls and write data
  logic                   en_r     [REPLICAS];
  logic                   we_r     [REPLICAS];
  logic [SLOT_ADDR_W-1:0] addr_r;
  logic [      LANES-1:0] wdata_r  [  PLANES];

  // read in flight
  logic                   access_r;
  logic                   data_r;

  // The buffer never puts a write of this slot on the channel in a cycle that reads it, so a
  // read and a write never meet here. A read takes the macros of both replicas.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < REPLICAS; r++) begin
        en_r[r] <= 1'b0;
        we_r[r] <= 1'b0;
      end
    end else begin
      for (int r = 0; r < REPLICAS; r++) begin
        en_r[r] <= i_read || (i_channel_write && int'(i_channel_replica) == r);
        we_r[r] <= !i_read && i_channel_write && int'(i_channel_replica) == r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) addr_r <= i_read_addr;
    else if (i_channel_write) addr_r <= i_channel_addr;
  end

  always_ff @(posedge i_clk) begin
    if (i_channel_write) wdata_r <= i_channel_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= 1'b0;
      data_r   <= 1'b0;
    end else begin
      access_r <= i_read;
      data_r   <= access_r;
    end
  end

  for (genvar r = 0; r < REPLICAS; r++) begin : g_replica
    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      ks_ram_1p #(
          .WIDTH(LANES),
          .DEPTH(SLOT_DEPTH)
      ) bank (
          .i_clk  (i_clk),
          .i_en   (en_r[r]),
          .i_we   (we_r[r]),
          .i_addr (addr_r),
          .i_wdata(wdata_r[p]),
          .o_rdata(o_rd_data[r][p])
      );
    end
  end

  assign o_rd_valid   = data_r;
  assign o_write_busy = we_r[0] || we_r[1];

`ifndef SYNTHESIS
  a_read_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_channel_write));
  a_one_replica_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(we_r[0] && we_r[1]));
  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!we_r[0] || en_r[0]) && (!we_r[1] || en_r[1]));
  a_read_at_macros :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_r |-> en_r[0] && !we_r[0] && en_r[1] && !we_r[1]);
  a_data_after_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_r == $past(access_r && i_rst_n));
`endif

endmodule
