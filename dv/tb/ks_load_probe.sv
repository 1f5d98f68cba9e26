// Loads and calibration reads are matched by $time, so both probes stay in one file and share
// one time unit. They take plain integers, so that the netlist simulation, which binds neither,
// compiles them without the design's packages. A unit's reset comes through registers of the top,
// which hold a random start value until the first reset reaches them, so each probe waits for
// that reset.

module ks_load_probe
  import ks_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load_valid,
    input logic i_load_ready,
    input int   i_load_slot,
    input logic i_rd_valid,
    input logic i_rd_ready,
    input logic i_core_wr_valid,
    input logic i_load_end_valid
);

  longint unsigned clocks = 0;
  longint unsigned last_edge;
  bit armed = 0;
  bit busy = 0;
  bit reading;
  load_record_t record;
  load_record_t empty;

  always @(posedge i_clk) begin
    if (clocks == 1) probe_period = $time - last_edge;
    last_edge = $time;
    clocks++;
    if (!i_rst_n) begin
      armed = 1;
      busy = 0;
    end else if (armed) begin
      if (busy && i_rd_valid) begin
        if (!reading) record.first_read = $time;
        reading = 1;
        if (i_rd_ready) record.reads.push_back($time);
      end
      if (busy && i_core_wr_valid) record.columns++;

      // a load ends one cycle after its last word, and the next can be taken in that cycle
      if (i_load_end_valid) begin
        if (!busy) begin
          tb_error("load probe: load end with no load running");
        end else begin
          record.cycles = clocks - record.start_clock;
          record.finish = $time;
          load_records.push_back(record);
        end
        busy = 0;
      end

      if (i_load_valid && i_load_ready) begin
        if (busy) tb_error("load probe: load taken while another runs");
        busy = 1;
        reading = 0;
        record = empty;
        record.start = $time;
        record.start_clock = clocks;
        record.slot = i_load_slot;
      end
    end
  end

endmodule

module ks_cal_read_probe
  import ks_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rd_valid,
    input logic i_rd_ready,
    input int   i_rd_slot,
    input int   i_rd_column
);

  bit armed = 0;

  always @(posedge i_clk)
    if (!i_rst_n) begin
      armed = 1;
    end else if (armed && i_rd_valid) begin
      if (!i_rd_ready) tb_error("calibration read probe: a calibration read refused outside reset");
      cal_reads.push_back('{time_seen: $time, slot: i_rd_slot, column: i_rd_column});
    end

endmodule
