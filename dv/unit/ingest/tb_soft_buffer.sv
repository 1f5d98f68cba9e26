`timescale 1ns / 1ps

module tb_soft_buffer #(
    parameter int    PORTS  = 4,
    parameter int    SLOTS  = 16,
    parameter string SUFFIX = ""
);
  import ks_pkg::*;
  import ks_ingest_pkg::*;

  localparam int COLUMNS = 40;
  localparam int WATCHDOG = 200000;
  localparam int WORD_W = PLANES * LANES;

  string name;
  string test;
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  int    errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", name, cycle);
  end

  // The slices take their reset through registers of the buffer, which hold their start values
  // until the first clock edge, so assertions wait until the reset has passed them.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  function automatic void fail(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // ports of the unit
  logic wr_valid[PORTS];
  write_req_t wr_req[PORTS];
  logic [LANES-1:0] wr_data[PORTS][PLANES];
  logic wr_ok[PORTS];
  logic wr_grant[PORTS];
  logic wr_reject[PORTS];
  logic [SLOTS-1:0] write_busy;
  logic cal_rd_valid = 1'b0;
  logic cal_rd_ready;
  slot_t cal_rd_slot = '0;
  column_t cal_rd_column = '0;
  logic cal_rd_data_valid;
  logic load_rd_valid = 1'b0;
  logic load_rd_ready;
  slot_t load_rd_slot = '0;
  column_t load_rd_column = '0;
  logic load_rd_data_valid;
  logic [LANES-1:0] rd_data[REPLICAS][PLANES];

  ks_soft_buffer #(
      .NUM_PORTS(PORTS),
      .NUM_SLOTS(SLOTS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_wr_valid          (wr_valid),
      .i_wr_req            (wr_req),
      .i_wr_data           (wr_data),
      .i_wr_ok             (wr_ok),
      .o_wr_grant          (wr_grant),
      .o_wr_reject         (wr_reject),
      .o_write_busy        (write_busy),
      .i_cal_rd_valid      (cal_rd_valid),
      .o_cal_rd_ready      (cal_rd_ready),
      .i_cal_rd_slot       (cal_rd_slot),
      .i_cal_rd_column     (cal_rd_column),
      .o_cal_rd_data_valid (cal_rd_data_valid),
      .i_load_rd_valid     (load_rd_valid),
      .o_load_rd_ready     (load_rd_ready),
      .i_load_rd_slot      (load_rd_slot),
      .i_load_rd_column    (load_rd_column),
      .o_load_rd_data_valid(load_rd_data_valid),
      .o_rd_data           (rd_data)
  );

  // allocator: one transfer per slot and replica, receiving on one port
  bit receiving[SLOTS][REPLICAS];
  int receiving_port[SLOTS][REPLICAS];
  int generation[SLOTS];

  typedef struct {
    int slot;
    int replica;
    int columns;
    int period;
  } packet_t;

  // ports as the ingest drives them
  packet_t queue[PORTS][$];
  bit active[PORTS];
  packet_t current[PORTS];
  int next_column[PORTS];
  int next_due[PORTS];
  bit showing[PORTS];
  int shown_at[PORTS];
  int decidable_from[PORTS];
  bit ok_now[PORTS];
  bit ok_then[PORTS];
  int packets_done[PORTS];
  int grants[PORTS];
  int rejects[PORTS];
  int longest_wait[PORTS];

  // Reads, with the cycle of the handshake and the cycle in which each is taken at the request
  // register. A calibration read is taken in the cycle after its handshake. A load waits in a
  // queue, and its head is taken in the first cycle in which the calibration request register is
  // empty, whatever slot calibration reads.
  typedef struct {
    int slot;
    int column;
    int accepted;
    int taken;
    int waited;
    bit held_other;
    bit sweep;
    int not_before;
  } read_t;

  read_t load_queue[$];
  read_t load_reads[$];
  read_t cal_reads[$];
  bit cal_registered = 1'b0;
  int cal_registered_slot = 0;
  read_t cal_script[int];
  int last_read_at[SLOTS];
  int columns_compared = 0;
  int unknown_reads = 0;
  int loads_taken = 0;
  int loads_held = 0;
  int loads_held_other = 0;
  int load_wait_cycles = 0;
  int ready_low_cycles = 0;
  int reads_together = 0;
  int last_load_return = -1;

  // controls of the sequence
  int load_hold_slot = -1;
  int cal_hold_slot = -1;
  int load_percent = 0;
  int cal_percent = 0;
  int load_pick_slot = -1;
  int cal_pick_slot = -1;
  int close_slot[$];
  int close_replica[$];
  int finished_at[PORTS];
  read_t readback[$];
  bit present_at_release = 1'b0;
  int sweep_packet_at = -1;
  int sweep_cal_at = -1;
  int sweep_load_at = -1;
  int sweep_slot = 0;
  int sweep_cal_slot = 0;
  int sweep_load_slot = 0;
  bit sweep_crowd = 1'b0;

  // What the ports showed, what was answered and which slots were read, by cycle. The channel
  // cannot be seen at the ports, so the reference replays a cycle once the reads taken in the
  // cycle after it have returned their data.
  localparam int LAG = SOFT_READ_LATENCY + 1;

  typedef struct {
    bit in_reset;
    bit decidable[PORTS];
    bit ok[PORTS];
    write_req_t req[PORTS];
    logic [WORD_W-1:0] data[PORTS];
    bit grant[PORTS];
    bit reject[PORTS];
    logic [SLOTS-1:0] busy;
  } cycle_log_t;

  cycle_log_t history[int];
  logic [SLOTS-1:0] read_mask[int];

  typedef struct {
    int port;
    int slot;
    int replica;
    int column;
    bit data_en;
    logic [WORD_W-1:0] data;
    int accepted;
    int channel;
  } word_t;

  // reference state, as it stood at the end of the cycle last replayed
  int replayed = -1;
  bit port_full[PORTS];
  word_t port_word[PORTS];
  int taken_last = -1;
  word_t in_flight[$];
  logic [WORD_W-1:0] bank[SLOTS][REPLICAS][COLUMNS];
  bit bank_known[SLOTS][REPLICAS][COLUMNS];
  int bank_writes[SLOTS][REPLICAS][COLUMNS];

  typedef struct {
    bit is_load;
    read_t read;
    logic [LANES-1:0] data[REPLICAS][PLANES];
    int writes_before;
  } returned_t;

  returned_t returned[$];
  int sweep_writes_before = 0;
  int sweep_before[2];
  int sweep_waiting[2];
  int sweep_after[2];
  int sweep_load_held = 0;
  int sweep_load_free = 0;

  function automatic void forget_banks();
    for (int s = 0; s < SLOTS; s++) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int c = 0; c < COLUMNS; c++) bank_known[s][r][c] = 1'b0;
      end
    end
  endfunction

  function automatic void forget_reads();
    for (int s = 0; s < SLOTS; s++) last_read_at[s] = -100;
  endfunction

  function automatic void forget_read_model();
    load_queue.delete();
    load_reads.delete();
    cal_reads.delete();
    cal_script.delete();
    cal_registered = 1'b0;
  endfunction

  function automatic read_t make_read(input int slot, input int column);
    read_t read;
    read.slot = slot;
    read.column = column;
    read.accepted = -1;
    read.taken = -1;
    read.waited = 0;
    read.held_other = 1'b0;
    read.sweep = 1'b0;
    read.not_before = 0;
    return read;
  endfunction

  function automatic void reset_ports();
    for (int p = 0; p < PORTS; p++) begin
      queue[p].delete();
      active[p] = 1'b0;
      showing[p] = 1'b0;
      ok_now[p] = 1'b0;
      ok_then[p] = 1'b0;
      next_due[p] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      for (int r = 0; r < REPLICAS; r++) receiving[s][r] = 1'b0;
    end
    forget_read_model();
    close_slot.delete();
    close_replica.delete();
  endfunction

  function automatic bit word_waits(input int slot, input int replica, input int column);
    for (int p = 0; p < PORTS; p++) begin
      if (port_full[p] && port_word[p].data_en && port_word[p].slot == slot &&
          port_word[p].replica == replica && port_word[p].column == column)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // a read taken in cycle R returns the words whose channel cycle is before R
  function automatic void compare_read(input returned_t item);
    read_t read;
    string source;
    read = item.read;
    source = item.is_load ? "load" : "calibration";
    if (read.sweep && read.slot == sweep_slot) begin
      if (word_waits(read.slot, 0, read.column)) sweep_waiting[item.is_load]++;
      else if (bank_writes[read.slot][0][read.column] > item.writes_before)
        sweep_after[item.is_load]++;
      else sweep_before[item.is_load]++;
    end
    for (int r = 0; r < REPLICAS; r++) begin
      logic [WORD_W-1:0] expected;
      if (!bank_known[read.slot][r][read.column]) begin
        unknown_reads++;
        continue;
      end
      expected = bank[read.slot][r][read.column];
      columns_compared++;
      for (int p = 0; p < PLANES; p++) begin
        if (item.data[r][p] !== expected[p*LANES+:LANES]) begin
          fail($sformatf("%s read of slot %0d column %0d taken in cycle %0d: replica %0d plane %0d differs from the word of the channel before it",
                         source, read.slot, read.column, read.taken, r, p));
          break;
        end
      end
    end
  endfunction

  function automatic void replay_reset();
    for (int p = 0; p < PORTS; p++) port_full[p] = 1'b0;
    taken_last = -1;
    in_flight.delete();
    forget_banks();
  endfunction

  // one cycle of the channel and the port registers, then the answers and o_write_busy of that
  // cycle, then the reads taken in the cycle after it
  function automatic void replay(input int at);
    cycle_log_t log;
    logic [SLOTS-1:0] reads;
    bit full_before[PORTS];
    int taken;
    if (!history.exists(at)) return;
    log = history[at];
    reads = read_mask.exists(at) ? read_mask[at] : '0;
    if (log.in_reset) begin
      replay_reset();
    end else begin
      // channel, whose take frees a port register only for the next cycle
      full_before = port_full;
      taken = -1;
      for (int k = 1; k <= PORTS; k++) begin
        int p;
        bit eligible;
        p = ((taken_last < 0 ? PORTS - 1 : taken_last) + k) % PORTS;
        eligible = port_full[p] && port_word[p].accepted < at &&
            (!port_word[p].data_en || !reads[port_word[p].slot]);
        if (eligible && taken < 0) taken = p;
        else if (eligible && taken_last < 0)
          fail($sformatf("cycle %0d: channel order after reset unknown, ports %0d and %0d waiting",
                         at, taken, p));
      end
      if (taken >= 0) begin
        word_t word;
        word = port_word[taken];
        port_full[taken] = 1'b0;
        taken_last = taken;
        if (word.data_en) begin
          bank[word.slot][word.replica][word.column] = word.data;
          bank_known[word.slot][word.replica][word.column] = 1'b1;
          bank_writes[word.slot][word.replica][word.column]++;
          foreach (in_flight[i]) begin
            if (in_flight[i].port == taken && in_flight[i].channel < 0) in_flight[i].channel = at;
          end
        end
      end

      // answers, which a reset in the next cycle suppresses
      for (int p = 0; p < PORTS; p++) begin
        if (history.exists(at + 1) && history[at+1].in_reset) break;
        if (!log.decidable[p]) begin
          if (log.grant[p] || log.reject[p])
            fail($sformatf("cycle %0d: port %0d answered with no word to decide", at, p));
          continue;
        end
        if (!log.ok[p]) begin
          if (!log.reject[p] || log.grant[p])
            fail($sformatf("cycle %0d: port %0d word with a failed check not rejected alone", at,
                           p));
        end else begin
          bit free;
          free = !full_before[p] && (!log.req[p].data_en || !reads[log.req[p].xfer.slot]);
          if (log.reject[p]) fail($sformatf("cycle %0d: port %0d rejected a word whose check passed", at, p));
          if (free && !log.grant[p])
            fail($sformatf("cycle %0d: port %0d word not granted with its port register %s and its slot %s",
                           at, p, full_before[p] ? "full" : "free",
                           reads[log.req[p].xfer.slot] ? "read" : "not read"));
          if (!free && log.grant[p])
            fail($sformatf("cycle %0d: port %0d word granted with its port register %s and its slot %s",
                           at, p, full_before[p] ? "full" : "free",
                           reads[log.req[p].xfer.slot] ? "read" : "not read"));
        end
        if (log.grant[p] && !full_before[p]) begin
          word_t word;
          word.port = p;
          word.slot = int'(log.req[p].xfer.slot);
          word.replica = int'(log.req[p].xfer.replica);
          word.column = int'(log.req[p].column);
          word.data_en = log.req[p].data_en;
          word.data = log.data[p];
          word.accepted = at;
          word.channel = -1;
          port_word[p] = word;
          port_full[p] = 1'b1;
          if (word.data_en) in_flight.push_back(word);
        end
      end

      // busy from the grant of a data word to three cycles after its channel cycle
      for (int s = 0; s < SLOTS; s++) begin
        bit expected;
        expected = 1'b0;
        foreach (in_flight[i]) begin
          if (in_flight[i].slot == s && in_flight[i].accepted + 1 <= at &&
              (in_flight[i].channel < 0 || in_flight[i].channel + 3 >= at))
            expected = 1'b1;
        end
        if (log.busy[s] !== expected)
          fail($sformatf("cycle %0d: o_write_busy of slot %0d is %b, expected %b", at, s,
                         log.busy[s], expected));
      end
      for (int i = in_flight.size() - 1; i >= 0; i--) begin
        if (in_flight[i].channel >= 0 && in_flight[i].channel + 3 < at) in_flight.delete(i);
      end
    end

    // reads taken in the next cycle see every channel cycle up to this one
    for (int i = returned.size() - 1; i >= 0; i--) begin
      if (returned[i].read.taken == at + 1) begin
        compare_read(returned[i]);
        returned.delete(i);
      end
    end
    for (int i = returned.size() - 1; i >= 0; i--) begin
      if (returned[i].read.taken <= at) begin
        fail($sformatf("read of cycle %0d left uncompared", returned[i].read.taken));
        returned.delete(i);
      end
    end
    history.delete(at);
    if (read_mask.exists(at)) read_mask.delete(at);
    replayed = at;
  endfunction

  function automatic void mark_read(input int at, input int slot);
    if (!read_mask.exists(at)) read_mask[at] = '0;
    read_mask[at][slot] = 1'b1;
    last_read_at[slot] = at;
  endfunction

  function automatic bit check_passes(input int port, input xfer_id_t id);
    return receiving[id.slot][id.replica] && receiving_port[id.slot][id.replica] == port &&
        generation[id.slot] == int'(id.gen);
  endfunction

  // a load waiting in the queue does not read its slot, so only reads taken count
  function automatic bit slot_read_lately(input int slot, input int since);
    return last_read_at[slot] >= since - 3;
  endfunction

  // All inputs change at the clock edge, after the unit has sampled them, and every output is
  // checked as it stood in the cycle that the edge ends.
  bit in_reset = 1'b0;

  always @(posedge clk) begin
    bit ok_next[PORTS];
    cycle_log_t log;

    log.in_reset = !rst_n;
    log.busy = write_busy;
    for (int p = 0; p < PORTS; p++) begin
      log.decidable[p] = 1'b0;
      log.ok[p] = wr_ok[p];
      log.req[p] = wr_req[p];
      log.data[p] = {wr_data[p][2], wr_data[p][1], wr_data[p][0]};
      log.grant[p] = 1'b0;
      log.reject[p] = 1'b0;
    end

    // outputs in reset
    if (!rst_n) begin
      if (load_rd_ready === 1'b1 || cal_rd_ready === 1'b1) fail("read ready in reset");
      if (in_reset) begin
        if (load_rd_data_valid !== 1'b0 || cal_rd_data_valid !== 1'b0)
          fail("read data valid after a reset edge");
        for (int p = 0; p < PORTS; p++) begin
          if (wr_grant[p] !== 1'b0 || wr_reject[p] !== 1'b0)
            fail($sformatf("port %0d answered after a reset edge", p));
        end
        if (write_busy !== '0) fail($sformatf("o_write_busy %b after a reset edge", write_busy));
      end
      forget_read_model();
      in_reset = 1'b1;
    end else begin
      if (in_reset && (load_rd_ready !== 1'b1 || !load_rd_valid))
        fail("load read of the first cycle after reset not taken");
      in_reset = 1'b0;

      // answers to the words decided in the cycle before
      for (int p = 0; p < PORTS; p++) begin
        if (wr_grant[p] === 1'bx || wr_reject[p] === 1'bx) fail($sformatf("port %0d answer unknown", p));
        if (wr_grant[p] && wr_reject[p]) fail($sformatf("port %0d granted and rejected at once", p));
        if (history.exists(cycle - 1)) begin
          history[cycle-1].grant[p] = wr_grant[p] === 1'b1;
          history[cycle-1].reject[p] = wr_reject[p] === 1'b1;
        end
        if ((wr_grant[p] || wr_reject[p]) && !(showing[p] && shown_at[p] < cycle)) begin
          fail($sformatf("port %0d answered with no word shown in the cycle before", p));
        end else if (wr_grant[p] || wr_reject[p]) begin
          int wait_cycles;
          wait_cycles = cycle - decidable_from[p];
          if (decidable_from[p] > cycle - 1)
            fail($sformatf("port %0d answered before its check applied", p));
          if (wr_grant[p] && !ok_then[p]) fail($sformatf("port %0d granted a word whose check failed", p));
          if (wr_reject[p] && ok_then[p]) fail($sformatf("port %0d rejected a word whose check passed", p));
          if (wr_grant[p]) grants[p]++;
          if (wr_reject[p]) rejects[p]++;
          if (wr_grant[p] && wait_cycles > longest_wait[p] &&
              !(wr_req[p].data_en && slot_read_lately(int'(wr_req[p].xfer.slot), shown_at[p])))
            longest_wait[p] = wait_cycles;

          // next step of the packet
          showing[p] = 1'b0;
          if (wr_reject[p]) active[p] = 1'b0;
          else if (wr_req[p].end_packet) begin
            active[p] = 1'b0;
            packets_done[p]++;
            finished_at[p] = cycle;
            receiving[wr_req[p].xfer.slot][wr_req[p].xfer.replica] = 1'b0;
          end
        end else if (showing[p] && decidable_from[p] <= cycle - 1 && !ok_then[p]) begin
          fail($sformatf("port %0d word not rejected in the cycle after its check failed", p));
        end
        log.decidable[p] = showing[p] && shown_at[p] <= cycle && decidable_from[p] <= cycle;
      end

      // load queue, whose ready falls only while a second load waits behind the head
      if (load_rd_ready !== (load_queue.size() < 2))
        fail($sformatf("o_load_rd_ready %b with %0d loads waiting", load_rd_ready,
                       load_queue.size()));
      if (load_rd_ready !== 1'b1) ready_low_cycles++;
      if (load_queue.size() != 0) begin
        if (cal_registered) begin
          load_queue[0].waited++;
          if (cal_registered_slot != load_queue[0].slot) load_queue[0].held_other = 1'b1;
          load_wait_cycles++;
        end else begin
          read_t read;
          read = load_queue.pop_front();
          read.taken = cycle;
          mark_read(cycle, read.slot);
          loads_taken++;
          if (read.waited != 0) loads_held++;
          if (read.held_other) loads_held_other++;
          if (read.sweep && read.waited != 0) sweep_load_held++;
          if (read.sweep && read.waited == 0) sweep_load_free++;
          load_reads.push_back(read);
        end
      end
      if (load_rd_valid && load_rd_ready) begin
        read_t read;
        read = make_read(int'(load_rd_slot), int'(load_rd_column));
        read.accepted = cycle;
        read.sweep = sweep_load_at >= 0 && cycle == sweep_load_at + 1;
        load_queue.push_back(read);
      end

      // calibration reads, taken in the next cycle
      if (cal_rd_ready !== 1'b1) fail("calibration read held back");
      cal_registered = cal_rd_valid && cal_rd_ready;
      cal_registered_slot = int'(cal_rd_slot);
      if (cal_registered) begin
        read_t read;
        read = make_read(int'(cal_rd_slot), int'(cal_rd_column));
        read.accepted = cycle;
        read.taken = cycle + 1;
        read.sweep = sweep_cal_at >= 0 && cycle == sweep_cal_at + 1;
        cal_reads.push_back(read);
        mark_read(cycle + 1, int'(cal_rd_slot));
        if (load_rd_valid && load_rd_ready) reads_together++;
      end

      // one word on the read bus, each SOFT_READ_LATENCY - 1 cycles after it was taken
      if (load_rd_data_valid === 1'bx || cal_rd_data_valid === 1'bx) fail("read strobe unknown");
      if (load_rd_data_valid === 1'b1 && cal_rd_data_valid === 1'b1)
        fail("load and calibration strobes in the same cycle");
      if (load_rd_data_valid === 1'b1) begin
        if (load_reads.size() == 0) begin
          fail(load_queue.size() != 0 ? "load data of a load held at the request register" :
                                        "load data with no load read taken");
        end else begin
          returned_t item;
          int due;
          item.read = load_reads.pop_front();
          due = item.read.taken + SOFT_READ_LATENCY - 1;
          if (cycle != due)
            fail($sformatf("load of slot %0d column %0d handshaken in cycle %0d returned %0d cycles after it, %0d expected",
                           item.read.slot, item.read.column, item.read.accepted,
                           cycle - item.read.accepted, due - item.read.accepted));
          item.is_load = 1'b1;
          item.data = rd_data;
          item.writes_before = sweep_writes_before;
          returned.push_back(item);
          last_load_return = cycle;
        end
      end else if (load_reads.size() != 0 &&
                   cycle == load_reads[0].taken + SOFT_READ_LATENCY - 1) begin
        fail($sformatf("load of slot %0d column %0d handshaken in cycle %0d not returned %0d cycles after it",
                       load_reads[0].slot, load_reads[0].column, load_reads[0].accepted,
                       cycle - load_reads[0].accepted));
      end else if (load_reads.size() != 0 && cycle > load_reads[0].taken + 100) begin
        fail("load read never returned");
        void'(load_reads.pop_front());
      end
      if (cal_rd_data_valid === 1'b1) begin
        if (cal_reads.size() == 0 || cal_reads[0].accepted + SOFT_READ_LATENCY != cycle) begin
          fail("calibration data not exactly SOFT_READ_LATENCY cycles after its read");
        end else begin
          returned_t item;
          item.read = cal_reads.pop_front();
          item.is_load = 1'b0;
          item.data = rd_data;
          item.writes_before = sweep_writes_before;
          returned.push_back(item);
        end
      end
      if (cal_reads.size() != 0 && cycle >= cal_reads[0].accepted + SOFT_READ_LATENCY) begin
        fail($sformatf("calibration read of slot %0d column %0d handshaken in cycle %0d not answered %0d cycles after it",
                       cal_reads[0].slot, cal_reads[0].column, cal_reads[0].accepted,
                       SOFT_READ_LATENCY));
        void'(cal_reads.pop_front());
      end
    end
    history[cycle] = log;
    if (history.exists(cycle - LAG)) replay(cycle - LAG);

    // allocator: closes take effect in the next cycle, and the check of the id shown in this
    // cycle is given against the table of the next
    if (rst_n) begin
      while (close_slot.size() != 0) begin
        receiving[close_slot.pop_front()][close_replica.pop_front()] = 1'b0;
      end
    end
    for (int p = 0; p < PORTS; p++) ok_next[p] = rst_n && check_passes(p, wr_req[p].xfer);
    if (rst_n) present_at_release = 1'b0;
    if (rst_n && cycle == sweep_packet_at) begin
      send(0, sweep_slot, 0, 1, 1);
      if (sweep_crowd) for (int p = 1; p < PORTS; p++) send(p, p, 0, 1, 1);
    end

    // port words for the next cycle
    for (int p = 0; p < PORTS; p++) begin
      xfer_id_t shown_id;
      shown_id = wr_req[p].xfer;
      if ((rst_n || present_at_release) && !active[p] && !showing[p] && queue[p].size() != 0) begin
        current[p] = queue[p].pop_front();
        active[p] = 1'b1;
        next_column[p] = 0;
        next_due[p] = cycle + current[p].period;
        receiving[current[p].slot][current[p].replica] = 1'b1;
        receiving_port[current[p].slot][current[p].replica] = p;
      end
      if ((rst_n || present_at_release) && active[p] && !showing[p] && cycle + 1 >= next_due[p]) begin
        write_req_t req;
        req.xfer = '{slot: slot_t'(current[p].slot), replica: current[p].replica[0],
                     gen: gen_t'(generation[current[p].slot])};
        req.column = column_t'(next_column[p]);
        req.data_en = next_column[p] < current[p].columns;
        req.end_packet = next_column[p] == current[p].columns;
        req.status = PACKET_OK;
        showing[p] = 1'b1;
        shown_at[p] = cycle + 1;
        decidable_from[p] = req.xfer === shown_id ? cycle + 1 : cycle + 2;
        wr_req[p] <= req;
        for (int k = 0; k < PLANES; k++) wr_data[p][k] <= req.data_en ? random_word_plane() : '0;
        next_column[p]++;
        next_due[p] = cycle + 1 + current[p].period;
      end
      if (!rst_n && !showing[p]) begin
        wr_req[p] <= '0;
        for (int k = 0; k < PLANES; k++) wr_data[p][k] <= '0;
      end
      wr_valid[p] <= showing[p];
      ok_then[p] = ok_now[p];
      ok_now[p] = ok_next[p];
      wr_ok[p] <= ok_next[p];
    end

    // reads for the next cycle
    if (rst_n && load_rd_valid && load_rd_ready && readback.size() != 0 &&
        readback[0].slot == int'(load_rd_slot) && readback[0].column == int'(load_rd_column))
      void'(readback.pop_front());
    if (!rst_n) begin
      load_rd_valid <= present_at_release;
      load_rd_slot <= '0;
      load_rd_column <= 1;
    end else if (load_rd_valid && !load_rd_ready) begin
      // a read not taken stays as it is
    end else if (cycle == sweep_load_at) begin
      load_rd_valid <= 1'b1;
      load_rd_slot <= slot_t'(sweep_load_slot);
      load_rd_column <= '0;
    end else if (readback.size() != 0 && readback[0].not_before <= cycle + 1) begin
      load_rd_valid <= 1'b1;
      load_rd_slot <= slot_t'(readback[0].slot);
      load_rd_column <= column_t'(readback[0].column);
    end else if (load_hold_slot >= 0) begin
      load_rd_valid <= 1'b1;
      load_rd_slot <= slot_t'(load_hold_slot);
      load_rd_column <= column_t'($urandom_range(0, COLUMNS - 1));
    end else if ($urandom_range(0, 99) < load_percent) begin
      load_rd_valid <= 1'b1;
      load_rd_slot <= slot_t'(load_pick_slot >= 0 ? load_pick_slot : $urandom_range(0, SLOTS - 1));
      load_rd_column <= column_t'($urandom_range(0, COLUMNS - 1));
    end else begin
      load_rd_valid <= 1'b0;
    end
    if (!rst_n) begin
      cal_rd_valid <= present_at_release;
      cal_rd_slot <= slot_t'(1);
      cal_rd_column <= 2;
    end else if (cycle == sweep_cal_at) begin
      cal_rd_valid <= 1'b1;
      cal_rd_slot <= slot_t'(sweep_cal_slot);
      cal_rd_column <= '0;
    end else if (cal_script.exists(cycle + 1)) begin
      cal_rd_valid <= 1'b1;
      cal_rd_slot <= slot_t'(cal_script[cycle+1].slot);
      cal_rd_column <= column_t'(cal_script[cycle+1].column);
      cal_script.delete(cycle + 1);
    end else if (cal_hold_slot >= 0) begin
      cal_rd_valid <= 1'b1;
      cal_rd_slot <= slot_t'(cal_hold_slot);
      cal_rd_column <= column_t'($urandom_range(0, COLUMNS - 1));
    end else if ($urandom_range(0, 99) < cal_percent) begin
      cal_rd_valid <= 1'b1;
      cal_rd_slot <= slot_t'(cal_pick_slot >= 0 ? cal_pick_slot : $urandom_range(0, SLOTS - 1));
      cal_rd_column <= column_t'($urandom_range(0, COLUMNS - 1));
    end else begin
      cal_rd_valid <= 1'b0;
    end
  end

  function automatic logic [LANES-1:0] random_word_plane();
    logic [LANES-1:0] word;
    for (int i = 0; i < LANES / 32; i++) word[i*32+:32] = $urandom();
    return word;
  endfunction

  // sequence helpers
  function automatic void allocate(input int slot);
    generation[slot] = (generation[slot] + 1) % (1 << GEN_W);
  endfunction

  function automatic void send(input int port, input int slot, input int replica,
                               input int columns, input int period);
    queue[port].push_back('{slot, replica, columns, period});
  endfunction

  task automatic wait_ports(input string what, input int limit = 20000);
    int start;
    bit busy;
    start = cycle;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) busy |= active[p] || showing[p] || queue[p].size() != 0;
    end while (busy && cycle - start < limit);
    if (busy) fail($sformatf("%s: ports still busy after %0d cycles", what, limit));
  endtask

  function automatic bit reads_pending();
    return readback.size() != 0 || load_queue.size() != 0 || load_reads.size() != 0 ||
        cal_reads.size() != 0 || cal_script.size() != 0;
  endfunction

  task automatic wait_reads(input string what, input int limit);
    int start;
    start = cycle;
    while (reads_pending() && cycle - start < limit) @(negedge clk);
    if (reads_pending()) fail($sformatf("%s: reads not answered after %0d cycles", what, limit));
  endtask

  task automatic read_back(input int slot, input int columns);
    for (int c = 0; c < columns; c++) readback.push_back(make_read(slot, c));
    wait_reads("read back", 4 * columns + 100);
  endtask

  function automatic void check_wait_bound(input string what, input int bound);
    for (int p = 0; p < PORTS; p++) begin
      $display("%s: %s: port %0d %0d grants, %0d rejects, longest wait %0d cycles", name, what, p,
               grants[p], rejects[p], longest_wait[p]);
      if (longest_wait[p] > bound)
        fail($sformatf("%s: port %0d waited %0d cycles for the channel, at most %0d expected", what,
                       p, longest_wait[p], bound));
    end
  endfunction

  function automatic void clear_counts();
    for (int p = 0; p < PORTS; p++) begin
      grants[p] = 0;
      rejects[p] = 0;
      longest_wait[p] = 0;
    end
  endfunction

  task automatic same_cycle(input int period);
    string what;
    what = $sformatf("every port completes a word in the same cycle, %0d cycles a word", period);
    clear_counts();
    @(negedge clk);
    for (int p = 0; p < PORTS; p++) begin
      allocate(p);
      send(p, p, p % 2, COLUMNS, period);
      if (SLOTS > PORTS) begin
        allocate(p + PORTS);
        send(p, p + PORTS, (p + 1) % 2, COLUMNS, period);
      end
    end
    wait_ports(what);
    check_wait_bound(what, PORTS);
    for (int p = 0; p < PORTS; p++) begin
      if (packets_done[p] == 0) fail($sformatf("%s: port %0d finished no packet", what, p));
      read_back(p, COLUMNS);
      if (SLOTS > PORTS) read_back(p + PORTS, COLUMNS);
    end
  endtask

  task automatic reset_unit(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    reset_ports();
    forget_reads();
    load_hold_slot = -1;
    cal_hold_slot = -1;
  endtask

  // A calibration read or a load of column 0 of a slot, or both, swept from before the word for
  // that column is shown to after it is written. Each client reads the slot given for it (-1 for
  // none), and a load follows the calibration read by each delay of the range in turn, so that
  // some loads wait behind it. With crowd, every other port shows a word in the same cycle, so the
  // word may wait in its port register for the channel.
  task automatic read_write_sweep(input int cal_slot, input int load_slot, input int delay_low,
                                  input int delay_high, input bit crowd, input string what);
    int base;
    int held_before;
    int free_before;
    sweep_slot = SLOTS - 1;
    sweep_cal_slot = cal_slot;
    sweep_load_slot = load_slot;
    for (int client = 0; client < 2; client++) begin
      sweep_before[client] = 0;
      sweep_waiting[client] = 0;
      sweep_after[client] = 0;
    end
    held_before = sweep_load_held;
    free_before = sweep_load_free;
    allocate(sweep_slot);
    send(0, sweep_slot, 0, 1, 1);
    wait_ports({what, ": first word"});
    for (int offset = -4; offset <= 8; offset++) begin
      for (int delay = delay_low; delay <= delay_high; delay++) begin
        repeat (LAG + 8) @(negedge clk);
        sweep_writes_before = bank_writes[sweep_slot][0][0];
        allocate(sweep_slot);
        if (crowd) for (int p = 1; p < PORTS; p++) allocate(p);
        sweep_crowd = crowd;
        base = cycle + 8;
        sweep_packet_at = base;
        if (cal_slot >= 0) sweep_cal_at = base + offset;
        if (load_slot >= 0) sweep_load_at = base + offset + (cal_slot >= 0 ? delay : 0);
        while (cycle <= base + 12) @(negedge clk);
        wait_ports({what, ": swept word"});
        wait_reads(what, 100);
        repeat (LAG + 8) @(negedge clk);
        sweep_packet_at = -1;
        sweep_cal_at = -1;
        sweep_load_at = -1;
        sweep_crowd = 1'b0;
      end
    end
    for (int client = 0; client < 2; client++) begin
      string source;
      source = client ? "load" : "calibration read";
      if ((client ? load_slot : cal_slot) != sweep_slot) continue;
      $display("%s: %s: %s before the grant %0d, while the word waited %0d, after its write %0d",
               name, what, source, sweep_before[client], sweep_waiting[client],
               sweep_after[client]);
      if (sweep_before[client] == 0 || sweep_waiting[client] == 0 || sweep_after[client] == 0)
        fail($sformatf("%s: the %s sweep missed a case of the read and write rule", what, source));
    end
    if (cal_slot >= 0 && load_slot >= 0) begin
      $display("%s: %s: loads held behind the calibration read %0d, not held %0d", name, what,
               sweep_load_held - held_before, sweep_load_free - free_before);
      if (sweep_load_held == held_before || sweep_load_free == free_before)
        fail($sformatf("%s: the sweep missed a load held or a load not held", what));
    end
  endtask

  task automatic run_read_sweeps();
    int swept;
    int other;
    swept = SLOTS - 1;
    other = 0;
    read_write_sweep(swept, -1, 0, 0, 1'b0, "calibration read across a grant");
    read_write_sweep(-1, swept, 0, 0, 1'b0, "load read across a grant");
    read_write_sweep(swept, -1, 0, 0, 1'b1, "calibration read across a grant, every port writing");
    read_write_sweep(-1, swept, 0, 0, 1'b1, "load read across a grant, every port writing");
    read_write_sweep(swept, swept, -2, 2, 1'b0,
                     "calibration read and load of the slot across a grant and each other");
    read_write_sweep(other, swept, -2, 2, 1'b0,
                     "load across a grant and a calibration read of another slot");
    read_write_sweep(swept, other, -2, 2, 1'b0,
                     "calibration read across a grant and a load of another slot");
    read_write_sweep(swept, swept, -2, 2, 1'b1,
                     "calibration read and load of the slot across a grant, every port writing");
    read_write_sweep(other, swept, -2, 2, 1'b1,
                     "load across a grant and a calibration read of another slot, every port writing");
  endtask

  // Loads of one slot and calibration reads of another, or of the same, at random in the same
  // cycles. Every column of both slots must have been written before.
  task automatic reads_meet(input int load_slot, input int cal_slot, input int cycles);
    string what;
    int held_before;
    int other_before;
    int together_before;
    int taken_before;
    what = $sformatf("loads of slot %0d with calibration reads of slot %0d", load_slot, cal_slot);
    held_before = loads_held;
    other_before = loads_held_other;
    together_before = reads_together;
    taken_before = loads_taken;
    load_pick_slot = load_slot;
    cal_pick_slot = cal_slot;
    load_percent = 70;
    cal_percent = 40;
    repeat (cycles) @(negedge clk);
    load_percent = 0;
    cal_percent = 0;
    load_pick_slot = -1;
    cal_pick_slot = -1;
    wait_reads(what, 200);
    $display("%s: %s: %0d loads, %0d held, %0d behind another slot, %0d cycles with both handshaken",
             name, what, loads_taken - taken_before, loads_held - held_before,
             loads_held_other - other_before, reads_together - together_before);
    if (reads_together == together_before) fail($sformatf("%s: no cycle with both reads", what));
    if (load_slot != cal_slot && loads_held_other == other_before)
      fail($sformatf("%s: no load held behind a calibration read of another slot", what));
    if (load_slot == cal_slot && loads_held == held_before)
      fail($sformatf("%s: no load held behind a calibration read", what));
  endtask

  // A stream of loads of one slot, one a cycle, and a run of calibration reads starting four
  // cycles after its first load. Each run cycle holds the whole stream for one cycle, and from
  // the second held cycle on two loads wait, so ready falls for as many cycles as the run is long.
  task automatic load_behind_cal_run(input int load_slot, input int cal_slot, input int length);
    string what;
    int start;
    int low_before;
    int other_before;
    int expected;
    what = $sformatf("loads of slot %0d behind %0d calibration reads of slot %0d", load_slot,
                     length, cal_slot);
    @(negedge clk);
    start = cycle;
    low_before = ready_low_cycles;
    other_before = loads_held_other;
    for (int c = 0; c < COLUMNS; c++) readback.push_back(make_read(load_slot, c));
    for (int k = 0; k < length; k++) cal_script[start+4+k] = make_read(cal_slot, (3 * k) % COLUMNS);
    wait_reads(what, COLUMNS + length + 100);
    expected = start + COLUMNS + SOFT_READ_LATENCY + length;
    $display("%s: %s: last load returned in cycle %0d, ready low in %0d cycles", name, what,
             last_load_return - start, ready_low_cycles - low_before);
    if (last_load_return != expected)
      fail($sformatf("%s: last load returned %0d cycles after the stream began, expected %0d",
                     what, last_load_return - start, expected - start));
    if (ready_low_cycles - low_before != length)
      fail($sformatf("%s: o_load_rd_ready low in %0d cycles, expected %0d", what,
                     ready_low_cycles - low_before, length));
    if (load_slot != cal_slot && loads_held_other == other_before)
      fail($sformatf("%s: no load held behind the run", what));
  endtask

  // The same runs with a load every other cycle, one of them in the cycle of the first
  // calibration read, so that loads also arrive during a run and the queue fills only for a
  // while
  task automatic loads_across_cal_run(input int load_slot, input int cal_slot, input int length);
    string what;
    int start;
    int held_before;
    what = $sformatf("loads of slot %0d every other cycle across %0d calibration reads of slot %0d",
                     load_slot, length, cal_slot);
    @(negedge clk);
    start = cycle;
    held_before = loads_held;
    for (int k = 0; k < length; k++) cal_script[start+6+k] = make_read(cal_slot, (5 * k) % COLUMNS);
    for (int k = 0; k < length / 2 + 8; k++) begin
      read_t read;
      read = make_read(load_slot, (7 * k) % COLUMNS);
      read.not_before = start + 2 + 2 * k;
      readback.push_back(read);
    end
    wait_reads(what, length + 100);
    if (loads_held == held_before) fail($sformatf("%s: no load held", what));
  endtask

  task automatic run_cal_runs(input int load_slot, input int cal_slot);
    int lengths[7] = '{1, 2, 3, 5, 8, 13, 20};
    foreach (lengths[i]) load_behind_cal_run(load_slot, cal_slot, lengths[i]);
    foreach (lengths[i]) loads_across_cal_run(load_slot, cal_slot, lengths[i]);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "";
    name = {"tb_soft_buffer", test == "" ? "" : {"_", test}, SUFFIX};
    for (int p = 0; p < PORTS; p++) begin
      packets_done[p] = 0;
      finished_at[p] = 0;
    end
    for (int s = 0; s < SLOTS; s++) generation[s] = 0;
    reset_ports();
    forget_banks();
    clear_counts();

    // a load, a calibration read and a word in the first cycle after reset
    repeat (3) @(negedge clk);
    allocate(0);
    send(0, 0, 0, 4, 1);
    present_at_release = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    wait_ports("first cycle after reset");
    read_back(0, 4);
    if (test == "read_sweep") begin
      run_read_sweeps();
      finish_test();
    end

    // every port at once, at Z of 256 and 128
    same_cycle(12);
    same_cycle(6);

    // loads and calibration reads of written slots in the same cycles, in other read groups
    // where the build has them, and then of one slot
    reads_meet(1, 2 * PORTS - 2, 400);
    reads_meet(2 * PORTS - 2, 1, 400);
    reads_meet(2, 3, 400);
    reads_meet(3, 3, 400);
    run_cal_runs(0, 2 * PORTS - 1);
    run_cal_runs(2 * PORTS - 1, 2 * PORTS - 1);

    // words of port 0 held by loads of their slot and then by calibration reads, while the other
    // ports keep writing other slots
    begin
      int held_slot;
      int granted_before;
      held_slot = SLOTS - 1;
      clear_counts();
      allocate(held_slot);
      load_hold_slot = held_slot;
      repeat (3) @(negedge clk);
      send(0, held_slot, 1, 12, 6);
      for (int p = 1; p < PORTS; p++) begin
        allocate(p);
        send(p, p, 0, COLUMNS, 6);
      end
      repeat (100) @(negedge clk);
      granted_before = grants[0];
      cal_hold_slot = held_slot;
      repeat (2) @(negedge clk);
      load_hold_slot = -1;
      repeat (100) @(negedge clk);
      if (grants[0] != granted_before || grants[0] != 0)
        fail($sformatf("port 0 had %0d words granted while its slot was read", grants[0]));
      if (!showing[0]) fail("port 0 shows no word while its slot is read");
      cal_hold_slot = -1;
      wait_ports("words held by reads");
      check_wait_bound("words held by reads (port 0 excluded from the bound)", 1 << 30);
      for (int p = 1; p < PORTS; p++) begin
        if (longest_wait[p] > PORTS)
          fail($sformatf("port %0d waited %0d cycles while port 0 was held", p, longest_wait[p]));
      end
      read_back(held_slot, 12);
      for (int p = 1; p < PORTS; p++) read_back(p, COLUMNS);
    end

    // a close while a word waits behind a read drops the word at once
    begin
      int held_slot;
      int rejected_before;
      held_slot = SLOTS - 2;
      allocate(held_slot);
      load_hold_slot = held_slot;
      repeat (3) @(negedge clk);
      send(PORTS - 1, held_slot, 0, 12, 6);
      repeat (60) @(negedge clk);
      rejected_before = rejects[PORTS-1];
      close_slot.push_back(held_slot);
      close_replica.push_back(0);
      repeat (4) @(negedge clk);
      if (rejects[PORTS-1] != rejected_before + 1)
        fail("a word whose transfer was closed while its slot was read was not rejected");
      load_hold_slot = -1;
      wait_ports("closed while held");
    end

    // every port shows its next word right after each answer
    begin
      int least;
      int most;
      clear_counts();
      for (int p = 0; p < PORTS; p++) begin
        allocate(p);
        send(p, p, 1, COLUMNS, 1);
        allocate(p + PORTS);
        send(p, p + PORTS, 0, COLUMNS, 1);
      end
      wait_ports("back to back");
      check_wait_bound("back to back", PORTS);
      least = finished_at[0];
      most = finished_at[0];
      for (int p = 1; p < PORTS; p++) begin
        if (finished_at[p] < least) least = finished_at[p];
        if (finished_at[p] > most) most = finished_at[p];
      end
      $display("%s: back to back: ports finished from cycle %0d to %0d", name, least, most);
      if (most - least > PORTS)
        fail($sformatf("back to back: ports finished %0d cycles apart", most - least));
    end

    // reset while words wait behind reads, then traffic again
    begin
      int held_slot;
      held_slot = 2;
      allocate(held_slot);
      cal_hold_slot = held_slot;
      for (int p = 0; p < PORTS; p++) begin
        allocate(p == 0 ? held_slot : p + PORTS);
        send(p, p == 0 ? held_slot : p + PORTS, 1, COLUMNS, 3);
      end
      repeat (60) @(negedge clk);
      if (!showing[0]) fail("no word waiting at the reset");
      reset_unit(5);
      allocate(1);
      send(1 % PORTS, 1, 1, 4, 1);
      present_at_release = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      wait_ports("first cycle after a reset in traffic");
      read_back(1, 4);
      clear_counts();
      same_cycle(6);
    end

    // random traffic with reads, closes and reset, on a fixed seed
    begin
      load_percent = 30;
      cal_percent = 15;
      for (int round = 0; round < 6; round++) begin
        int used[SLOTS];
        for (int s = 0; s < SLOTS; s++) used[s] = 0;
        clear_counts();
        for (int p = 0; p < PORTS; p++) begin
          int packets;
          packets = $urandom_range(1, 3);
          for (int k = 0; k < packets; k++) begin
            int slot;
            int replica;
            do begin
              slot = $urandom_range(0, SLOTS - 1);
              replica = $urandom_range(0, 1);
            end while (used[slot] & (1 << replica));
            used[slot] |= 1 << replica;
            allocate(slot);
            send(p, slot, replica, $urandom_range(1, COLUMNS), $urandom_range(1, 12));
          end
        end
        repeat ($urandom_range(20, 200)) @(negedge clk);
        for (int s = 0; s < SLOTS; s++) begin
          for (int r = 0; r < REPLICAS; r++) begin
            if (receiving[s][r] && $urandom_range(0, 5) == 0) begin
              close_slot.push_back(s);
              close_replica.push_back(r);
            end
          end
        end
        if (round == 3) begin
          reset_unit($urandom_range(1, 4));
          // one word alone first, so that the channel order is known again
          allocate(0);
          send(0, 0, 0, 1, 1);
          present_at_release = 1'b1;
          @(negedge clk);
          rst_n = 1'b1;
        end
        wait_ports($sformatf("random round %0d", round), 40000);
        check_wait_bound($sformatf("random round %0d (reads of a slot excluded)", round),
                         1 << 30);
      end
      load_percent = 0;
      cal_percent = 0;
      for (int s = 0; s < SLOTS; s++) read_back(s, COLUMNS);
    end

    run_read_sweeps();
    finish_test();
  end

  task automatic finish_test();
    wait_reads("end of test", 200);
    repeat (LAG + 20) @(negedge clk);
    $display("%s: %0d columns compared, %0d reads of unwritten columns, %0d of %0d loads held for %0d cycles, %0d behind another slot, ready low in %0d cycles",
             name, columns_compared, unknown_reads, loads_held, loads_taken, load_wait_cycles,
             loads_held_other, ready_low_cycles);
    if (columns_compared == 0) fail("no column compared");
    if (loads_held_other == 0) fail("no load held behind a calibration read of another slot");
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  endtask

endmodule
