module ks_soft_buffer
  import ks_pkg::*;
  import ks_ingest_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_SLOTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // port writes, checked by the allocator in the same cycle
    input  logic                       i_wr_valid  [NUM_PORTS],
    input  write_req_t                 i_wr_req    [NUM_PORTS],
    input  logic       [    LANES-1:0] i_wr_data   [NUM_PORTS][PLANES],
    input  logic                       i_wr_ok     [NUM_PORTS],
    output logic                       o_wr_grant  [NUM_PORTS],
    output logic                       o_wr_reject [NUM_PORTS],
    output logic       [NUM_SLOTS-1:0] o_write_busy,

    // calibration reads
    input  logic                i_cal_rd_valid,
    output logic                o_cal_rd_ready,
    input  slot_t               i_cal_rd_slot,
    input  column_t             i_cal_rd_column,
    output logic                o_cal_rd_data_valid,
    output logic    [LANES-1:0] o_cal_rd_data      [REPLICAS][PLANES],

    // load reads
    input  logic                i_load_rd_valid,
    output logic                o_load_rd_ready,
    input  slot_t               i_load_rd_slot,
    input  column_t             i_load_rd_column,
    output logic                o_load_rd_data_valid,
    output logic    [LANES-1:0] o_load_rd_data      [REPLICAS][PLANES]
);

  localparam int INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int SELECT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic [INDEX_W-1:0] index_t;

  function automatic index_t slot_index(input slot_t slot);
    return (int'(slot) < NUM_SLOTS) ? index_t'(slot) : '0;
  endfunction

  // arbitration
  logic                    load_take;
  logic  [  NUM_SLOTS-1:0] reading;
  logic  [  NUM_PORTS-1:0] requests      [NUM_SLOTS][REPLICAS];

  // macro controls, registered
  logic                    en_r          [NUM_SLOTS][REPLICAS];
  logic                    we_r          [NUM_SLOTS][REPLICAS];
  logic  [SLOT_ADDR_W-1:0] addr_r        [NUM_SLOTS][REPLICAS];
  logic  [   SELECT_W-1:0] select_r      [NUM_SLOTS][REPLICAS];
  logic  [      LANES-1:0] read_data     [NUM_SLOTS][REPLICAS] [PLANES];

  // read returns
  logic                    cal_valid1_r;
  logic                    cal_valid2_r;
  slot_t                   cal_slot1_r;
  slot_t                   cal_slot2_r;
  logic                    load_valid1_r;
  logic                    load_valid2_r;
  slot_t                   load_slot1_r;
  slot_t                   load_slot2_r;

  // calibration first, then loads, then port writes
  assign o_cal_rd_ready = i_rst_n;
  assign o_load_rd_ready = i_rst_n && !(i_cal_rd_valid && i_cal_rd_slot == i_load_rd_slot);
  assign load_take = i_load_rd_valid && o_load_rd_ready;

  // The macro controls decode the raw requests. A refused load targets the slot calibration
  // reads and a refused write targets a slot being read, so the outcome matters only to grants.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reading[s] = (i_cal_rd_valid && int'(i_cal_rd_slot) == s) ||
          (i_load_rd_valid && int'(i_load_rd_slot) == s);
    end
  end

  // Only the port holding a transfer passes the check, so at most one port writes each
  // replica of a slot and no round robin among ports is needed.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_wr_grant[p] = i_wr_valid[p] && i_wr_ok[p] &&
          !(i_wr_req[p].data_en && reading[slot_index(i_wr_req[p].xfer.slot)]);
      o_wr_reject[p] = i_wr_valid[p] && !i_wr_ok[p];
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          requests[s][r][p] = i_wr_valid[p] && i_wr_ok[p] && i_wr_req[p].data_en &&
              int'(i_wr_req[p].xfer.slot) == s && int'(i_wr_req[p].xfer.replica) == r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int r = 0; r < REPLICAS; r++) begin
          en_r[s][r] <= 1'b0;
          we_r[s][r] <= 1'b0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        for (int r = 0; r < REPLICAS; r++) begin
          en_r[s][r] <= reading[s] || requests[s][r] != '0;
          we_r[s][r] <= !reading[s] && requests[s][r] != '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int r = 0; r < REPLICAS; r++) begin
        if (i_cal_rd_valid && int'(i_cal_rd_slot) == s) begin
          addr_r[s][r] <= SLOT_ADDR_W'(i_cal_rd_column);
        end else if (i_load_rd_valid && int'(i_load_rd_slot) == s) begin
          addr_r[s][r] <= SLOT_ADDR_W'(i_load_rd_column);
        end else begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (requests[s][r][p]) begin
              addr_r[s][r]   <= SLOT_ADDR_W'(i_wr_req[p].column);
              select_r[s][r] <= SELECT_W'(p);
            end
          end
        end
      end
    end
  end

  always_comb begin
    o_write_busy = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int r = 0; r < REPLICAS; r++)
      o_write_busy[s] = o_write_busy[s] | (en_r[s][r] & we_r[s][r]);
    end
  end

  // One macro row per slot, so a read of one slot never blocks a write to another. The port
  // keeps its write data stable in the cycle after the grant, when the macro takes it.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    for (genvar r = 0; r < REPLICAS; r++) begin : g_replica
      for (genvar p = 0; p < PLANES; p++) begin : g_plane
        ks_ram_1p #(
            .WIDTH(LANES),
            .DEPTH(SLOT_DEPTH)
        ) bank (
            .i_clk  (i_clk),
            .i_en   (en_r[s][r]),
            .i_we   (we_r[s][r]),
            .i_addr (addr_r[s][r]),
            .i_wdata(i_wr_data[select_r[s][r]][p]),
            .o_rdata(read_data[s][r][p])
        );
      end
    end
  end

  // read returns three cycles after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_valid1_r         <= 1'b0;
      cal_valid2_r         <= 1'b0;
      o_cal_rd_data_valid  <= 1'b0;
      load_valid1_r        <= 1'b0;
      load_valid2_r        <= 1'b0;
      o_load_rd_data_valid <= 1'b0;
    end else begin
      cal_valid1_r         <= i_cal_rd_valid;
      cal_valid2_r         <= cal_valid1_r;
      o_cal_rd_data_valid  <= cal_valid2_r;
      load_valid1_r        <= load_take;
      load_valid2_r        <= load_valid1_r;
      o_load_rd_data_valid <= load_valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cal_slot1_r  <= i_cal_rd_slot;
    cal_slot2_r  <= cal_slot1_r;
    load_slot1_r <= i_load_rd_slot;
    load_slot2_r <= load_slot1_r;
    if (cal_valid2_r) o_cal_rd_data <= read_data[slot_index(cal_slot2_r)];
    if (load_valid2_r) o_load_rd_data <= read_data[slot_index(load_slot2_r)];
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_check
    for (genvar r = 0; r < REPLICAS; r++) begin : g_replica
      a_one_writer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(requests[s][r]));
      a_read_or_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) reading[s] |=> !we_r[s][r]);
    end
  end

  a_cal_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cal_rd_valid |-> int'(i_cal_rd_slot) < NUM_SLOTS);
  a_load_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_rd_valid |-> int'(i_load_rd_slot) < NUM_SLOTS);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_load_rd_ready && !o_cal_rd_ready);
`endif

endmodule
