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

// Releases of slots after their loads, as the design document gives them. A load end of a slot
// that calibration does not hold reaches the allocator one cycle after the mapper's o_load_end,
// or two when it meets calibration's release, and the held slot one cycle after that release.
// A released slot must be back on the free list within the allocator's return bound.
module ks_slot_probe
  import ks_tb_pkg::*;
#(
    parameter int SLOTS = 16,
    parameter int PORTS = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_load_end_valid,
    input int               i_load_end_slot,
    input logic             i_hold_valid,
    input int               i_hold_slot,
    input logic             i_cal_release_valid,
    input logic             i_release_valid,
    input int               i_release_slot,
    input logic [SLOTS-1:0] i_pending
);

  localparam int RETURN_BOUND = SLOTS + 2 * PORTS + 6;

  bit armed = 0;
  bit held;
  bit ended;
  int held_slot;
  int due[2];
  bit waiting[SLOTS];
  int waited[SLOTS];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed = 1;
      held = 0;
      ended = 0;
      due = '{-1, -1};
      waiting = '{default: 0};
    end else if (armed) begin
      bit keep;

      // returns to the free list
      for (int s = 0; s < SLOTS; s++) begin
        if (waiting[s]) begin
          waited[s]++;
          if (!i_pending[s]) begin
            slot_returns++;
            if (waited[s] - 1 > slot_return_longest) slot_return_longest = waited[s] - 1;
            waiting[s] = 0;
          end else if (waited[s] > RETURN_BOUND) begin
            tb_error($sformatf("slot probe: slot %0d not back on the free list %0d cycles after its release",
                               s, RETURN_BOUND));
            waiting[s] = 0;
          end
        end
      end

      // the release due in this cycle
      if (i_release_valid != (due[0] >= 0) || (i_release_valid && i_release_slot != due[0])) begin
        tb_error($sformatf("slot probe: release of slot %0d at the allocator, expected %0s", i_release_valid ?
                           i_release_slot : -1, due[0] >= 0 ? $sformatf("slot %0d", due[0]) : "none"));
      end
      if (i_release_valid && i_release_slot < SLOTS) begin
        waiting[i_release_slot] = 1;
        waited[i_release_slot]  = 0;
        slot_releases++;
      end
      due = '{due[1], -1};

      // load ends, calibration's hold and release
      keep = i_load_end_valid && held && !ended && i_load_end_slot == held_slot;
      if (i_cal_release_valid) begin
        if (!held) tb_error("slot probe: calibration released with no slot held");
        due[0] = held_slot;
        held = 0;
      end
      if (keep) ended = 1;
      else if (i_load_end_valid) due[i_cal_release_valid] = i_load_end_slot;
      if (i_hold_valid) begin
        held = 1;
        ended = 0;
        held_slot = i_hold_slot;
      end
    end
  end

endmodule
