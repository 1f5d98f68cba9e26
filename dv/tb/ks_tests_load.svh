class ks_load_tests extends ks_tests;
  localparam int CLOCK_HZ = 600_000_000;
  localparam int CORE_CYCLES = 5200;
  localparam int DEAD_DIE = 5 * 8 + 3;

  // A load of Nb columns ends Nb + L + 3 cycles after it is taken when no calibration read meets
  // it, with a read latency L of 8 (interface specification, section "Soft-buffer reads").
  localparam int LOAD_LATENCY = READ_LATENCY + 3;

  // settings of one load run
  string mode;
  bit require_met;
  bit full_rate;
  int warmup;
  int measured;
  int in_flight;

  // results
  longint unsigned window_start;
  longint unsigned window_end;
  int slot_samples[$];
  longint unsigned slot_sample_cycles[$];
  bit sampling;
  longint unsigned port_beats[4];
  longint unsigned port_waits[4];

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1;
    case (name)
      "load": load("full", 40);
      "load_snr": load("snr", 40);
      "load_skew": load("skew", 40);
      "load_dead_die": load("dead", 48);
      "load_cal": load("cal", 40);
      "load_long": load("full", 100 * env.build.cores);
      "load_snr_long": load("snr", 100 * env.build.cores);
      "load_skew_long": load("skew", 100 * env.build.cores);
      "load_dead_die_long": load("dead", 100 * env.build.cores);
      "load_cal_long": begin
        require_met = 1;
        load("cal", 100 * env.build.cores);
      end
      "load_snr_full_rate": load("snr", 40, 1);
      "load_snr_full_rate_long": load("snr", 100 * env.build.cores, 1);
      "load_full_rate_long": load("full", 100 * env.build.cores, 1);
      "tags_full": tags_full();
      "smoke": large_smoke();
      default: found = 0;
    endcase
  endtask

  // host and flash timing of a busy array, with the flash fast enough to feed every core
  function void realistic_timing();
    mem.aw_ready_percent = 75;
    mem.w_ready_percent = 75;
    mem.ar_ready_percent = 75;
    mem.r_gap_percent = 10;
    mem.read_delay_min = 20;
    mem.read_delay_max = 150;
    mem.write_delay_min = 20;
    mem.write_delay_max = 150;
    flash.ready_percent = 80;
    flash.sense_delay_min = 200;
    flash.sense_delay_max = 1000;
    flash.transfer_delay_min = 20;
    flash.transfer_delay_max = 200;
    flash.credit_delay_min = 1;
    flash.credit_delay_max = 300;
    flash.beat_gap_percent = full_rate ? 0 : 10;
    flash.balance_ports = 1;
  endfunction

  function int free_tag_except(ks_job batch[$]);
    int tag;
    bit taken;
    do begin
      tag = env.rng.below(env.build.tags);
      taken = sb.active.exists(tag);
      foreach (batch[i]) if (batch[i].tag == tag) taken = 1;
    end while (taken);
    return tag;
  endfunction

  function bit on_dead_die(ks_job job);
    return job.channel[0] * 8 + job.die[0] == DEAD_DIE || job.channel[1] * 8 + job.die[1] == DEAD_DIE;
  endfunction

  // Decode the frame in the model first and keep it only if it runs the whole budget.
  // The reads use the seeds of the flash back end, so pass 0 sees the same data.
  function bit whole_budget(ks_job job, int lost_replica);
    int slot = sb.code_slot[job.code_id];
    int frame = ks_frame_new_data(slot, job.seed);
    int model;
    int iterations;
    int converged;
    for (int r = 0; r < 2; r++) begin
      void'(ks_frame_locator(frame, r, job.channel[r], job.die[r], job.block[r], job.page[r]));
      void'(ks_frame_read(frame, r, job.channel_kind, job.snr_mdb, 0, job.seed + 104729 * r));
    end
    model = ks_job_new(slot, frame, 1, job.iterations);
    void'(ks_job_pass(model, lost_replica == 0 ? OUT_BLOCKED : OUT_DELIVERED,
                      lost_replica == 1 ? OUT_BLOCKED : OUT_DELIVERED));
    iterations = ks_job_field(model, KS_JF_ITERATIONS);
    converged = ks_job_field(model, KS_JF_CONVERGED);
    void'(ks_job_free(model));
    if (iterations == job.iterations && !converged) begin
      job.frame = frame;
      return 1;
    end
    void'(ks_frame_free(frame));
    return 0;
  endfunction

  function ks_job load_job(ks_job batch[$]);
    ks_job job = env.new_job(free_tag_except(batch), 0);
    int lost = -1;
    job.passes = 1;
    job.recipe = 0;
    job.iterations = 8;
    job.channel_kind = KS_CH_AWGN;

    // Decodes of one length keep the cores in fixed phases, in which a claimed frame's CRC read
    // never met another core's load. One job in 16 takes 12 iterations, which moves the phase of
    // its core by about half a decode, and no decode runs fewer than the target's 8 iterations.
    if (mode == "cal" && env.rng.below(16) == 0) job.iterations = 12;
    if (mode == "dead" && env.rng.chance(12)) begin
      lost = env.rng.below(2);
      job.channel[lost] = DEAD_DIE / 8;
      job.die[lost] = DEAD_DIE % 8;
      if (job.channel[1-lost] == job.channel[lost]) job.channel[1-lost] = (job.channel[lost] + 1) % 16;
    end
    for (int r = 0; r < 2; r++)
      if (r != lost && job.channel[r] * 8 + job.die[r] == DEAD_DIE) job.die[r] = (job.die[r] + 1) % 8;
    if (mode == "snr") begin
      job.snr_mdb = env.rng.range(1800, 3000);
      return job;
    end

    // a lone replica at the load SNR would be excluded, so the dead die's jobs are decoded from a clean one
    if (lost >= 0) begin
      job.snr_mdb = 5000;
      return job;
    end

    // below the two-replica threshold, so nearly every frame fails at the budget
    job.snr_mdb = 500;
    for (int attempt = 0; !whole_budget(job, lost); attempt++) begin
      if (attempt == 20) begin
        tb_error("load test: no frame that runs the whole budget in 20 draws");
        break;
      end
      job.seed = env.seed * 1000003 + env.next_seed++;
    end
    return job;
  endfunction

  task sample_slots();
    bit [31:0] free;
    sampling = 1;
    while (sampling) begin
      repeat (256) @(posedge env.vif.clk);
      if (!sampling) break;
      fw.read_ok(R_SLOTS_FREE, free);
      slot_samples.push_back(env.build.slots - int'(free));
      slot_sample_cycles.push_back(cycle);
    end
  endtask

  // stream beats and cycles with tready low under a valid beat, counted inside the window
  task watch_ports();
    bit counting;
    while (sb.completions < warmup + measured) begin
      @(posedge env.vif.clk);
      counting = sb.completions >= warmup;
      if (counting)
        for (int p = 0; p < env.build.ports; p++) begin
          if (env.vif.s_tvalid[p] && env.vif.s_tready[p]) port_beats[p]++;
          if (env.vif.s_tvalid[p] && !env.vif.s_tready[p]) port_waits[p]++;
        end
    end
  endtask

  // Every load is held to Nb + LOAD_LATENCY plus the information columns of one claimed frame,
  // which calibration may read ahead of it. The read rule itself is checked for every top-level
  // test at its end. Loads run one after another, so one pass over both lists finds the
  // calibration reads that meet each load.
  function void check_loads(string label, int expected_loads);
    bit presented[longint unsigned];
    int code = sb.code_slot[0];
    int nb = ks_code_param(code, KS_P_NB);
    int kb = nb - ks_code_param(code, KS_P_MB);
    int bound = nb + LOAD_LATENCY + kb;
    int first = 0;
    int met = 0;
    int met_own = 0;
    int over = 0;
    int wrong = 0;
    int most_reads = 0;
    int longest = -1;
    int longest_reads = 0;

    if (load_records.size() != expected_loads)
      tb_error($sformatf("the mapper probe saw %0d loads, the model decoded %0d jobs", load_records.size(),
                         expected_loads));
    foreach (cal_reads[i]) presented[cal_reads[i].time_seen] = 1;

    foreach (load_records[i]) begin
      load_record_t load = load_records[i];
      longint unsigned taken = load_last_take(load, presented);
      int reads = 0;
      int own = 0;
      while (first < cal_reads.size() && cal_reads[first].time_seen < load.first_read) first++;
      for (int r = first; r < cal_reads.size() && cal_reads[r].time_seen < taken; r++) begin
        reads++;
        if (cal_reads[r].slot == load.slot) own++;
      end

      if (load.cycles > bound || load.columns != nb) begin
        if (wrong < 8)
          tb_error($sformatf("load %0d of slot %0d: %0d cycles and %0d column words, the bound is %0d cycles for %0d columns",
                             i, load.slot, load.cycles, load.columns, bound, nb));
        wrong++;
      end
      if (load.cycles > nb + LOAD_LATENCY) over++;
      if (reads > 0) met++;
      if (own > 0) met_own++;
      if (reads > most_reads) most_reads = reads;
      if (longest < 0 || load.cycles > load_records[longest].cycles) begin
        longest = i;
        longest_reads = reads;
      end
    end
    if (wrong > 8) tb_error($sformatf("%0d loads over their bound or with columns missing", wrong));
    if (longest < 0) begin
      tb_error("the mapper probe saw no load");
      return;
    end

    $display("loads %s %s: %0d loads, longest %0d cycles with %0d calibration reads met, bound %0d = %0d columns + %0d + %0d information columns",
             env.build.name, label, load_records.size(), load_records[longest].cycles, longest_reads, bound,
             nb, LOAD_LATENCY, kb);
    $display("loads %s %s: %0d loads met calibration reads (%0d of their own slot), %0d took more than %0d cycles, at most %0d calibration reads met by one load, %0d calibration reads in all",
             env.build.name, label, met, met_own, over, nb + LOAD_LATENCY, most_reads, cal_reads.size());
    if (met > 0) sb.hit("load met calibration reads");
    if (over > 0) sb.hit("load longer than its columns and latency");
  endfunction

  // Jobs keep a fixed number in flight, and the throughput is taken between completion number
  // warmup and completion number warmup + measured, while the submission still keeps up.
  task load(string kind, int count, bit streams_at_full_rate = 0);
    ks_job submitted[$];
    longint unsigned finish_cycles[$];
    int total;
    int iterations_sum = 0;
    int in_window = 0;
    int other_in_window = 0;
    int timed_out = 0;
    int blocked = 0;
    int lost_jobs = 0;
    real cycles_per;
    real target_cycles;
    int occupancy_sum = 0;
    int occupancy_peak = 0;
    int window_samples = 0;
    int decoded = 0;
    longint unsigned waits = 0;
    string label;

    mode = kind;
    full_rate = streams_at_full_rate;
    label = full_rate ? {kind, " with full-rate streams"} : kind;
    measured = count;
    warmup = 4 * env.build.cores;
    in_flight = env.build.tags == 128 ? 32 : 10;
    if (mode == "skew") in_flight = env.build.tags == 128 ? 64 : 16;
    if (mode == "dead") in_flight = env.build.tags == 128 ? 48 : 16;
    total = warmup + measured + in_flight;

    env.bring_up(1, 0);
    load_records.delete();
    cal_reads.delete();
    realistic_timing();
    if (mode == "dead") begin
      // each port streams its packets one after another, so the timeout must cover a queue of them
      fw.set_register(R_TIMEOUT, 40000);
      flash.dead_die = DEAD_DIE;
    end

    // calibration claims frames while the load runs, and must not slow it
    if (mode == "cal") cal_tests.set_enable(1);

    // replica B senses end six to ten packet times after A's
    if (mode == "skew") begin
      int packet = 3 * ks_code_param(sb.code_slot[0], KS_P_N) / 64;
      flash.skew_min[1] = 6 * packet;
      flash.skew_max[1] = 10 * packet;
    end

    fork
      sample_slots();
      watch_ports();
    join_none
    while (submitted.size() < total) begin
      ks_job batch[$];
      while (sb.active.num() + batch.size() < in_flight && submitted.size() + batch.size() < total &&
             batch.size() < 8)
        batch.push_back(load_job(batch));
      if (batch.size() > 0) begin
        fw.submit(batch);
        foreach (batch[i]) submitted.push_back(batch[i]);
      end else begin
        repeat (32) @(posedge env.vif.clk);
      end
    end
    env.wait_done(600000);
    sampling = 0;

    // completion times in order, the dead die's jobs kept apart
    foreach (submitted[i]) begin
      ks_job job = submitted[i];
      finish_cycles.push_back(job.complete_cycle);
      if (!job.completed) continue;
      if (ks_job_field(job.model, KS_JF_ITERATIONS) > 0) decoded++;
      if (ks_job_field(job.model, KS_JF_STATUS) == ST_UNCORRECTABLE && mode != "snr" && !on_dead_die(job))
        sb.hit("load frame ran the whole budget");
      if (on_dead_die(job)) begin
        int flags = ks_job_field(job.model, KS_JF_FLAGS);
        lost_jobs++;
        if (flags & (FL_TIMEOUT_A | FL_TIMEOUT_B)) timed_out++;
        if (flags & (FL_BLOCKED_A | FL_BLOCKED_B)) blocked++;
        if (!(flags & (FL_TIMEOUT_A | FL_TIMEOUT_B | FL_BLOCKED_A | FL_BLOCKED_B)))
          tb_error($sformatf("%s: replica on the dead die neither timed out nor blocked", job.name()));
      end
    end
    finish_cycles.sort();
    window_start = finish_cycles[warmup - 1];
    window_end = finish_cycles[warmup + measured - 1];
    foreach (submitted[i])
      if (submitted[i].complete_cycle > window_start && submitted[i].complete_cycle <= window_end) begin
        in_window++;
        iterations_sum += ks_job_field(submitted[i].model, KS_JF_ITERATIONS);
        if (!on_dead_die(submitted[i])) other_in_window++;
      end
    cycles_per = real'(window_end - window_start) / measured;
    target_cycles = real'(CORE_CYCLES) / env.build.cores;
    foreach (slot_samples[i]) begin
      if (slot_sample_cycles[i] <= window_start || slot_sample_cycles[i] > window_end) continue;
      window_samples++;
      occupancy_sum += slot_samples[i];
      if (slot_samples[i] > occupancy_peak) occupancy_peak = slot_samples[i];
    end

    $display("throughput %s %s: %0d completions in %0d cycles after %0d, %0.1f cycles a codeword, %0d codewords a second at 600 MHz, target at least %0d",
             env.build.name, label, measured, window_end - window_start, warmup, cycles_per,
             longint'(CLOCK_HZ / cycles_per), longint'(CLOCK_HZ / target_cycles));
    $display("throughput %s %s: mean iterations %0.2f, slots held mean %0.2f peak %0d of %0d (%0d samples)",
             env.build.name, label, real'(iterations_sum) / in_window,
             real'(occupancy_sum) / (window_samples > 0 ? window_samples : 1), occupancy_peak,
             env.build.slots, window_samples);
    for (int p = 0; p < env.build.ports; p++) begin
      $display("throughput %s %s: stream port %0d carried %0.3f beats a cycle, tready low under a valid beat in %0d cycles (%0.1f%%)",
               env.build.name, label, p, real'(port_beats[p]) / (window_end - window_start), port_waits[p],
               100.0 * port_waits[p] / (window_end - window_start));
      waits += port_waits[p];
    end
    $display("throughput %s %s: tready low under a valid beat in %0d port cycles of %0d", env.build.name,
             label, waits, env.build.ports * (window_end - window_start));
    if (waits > 0) sb.hit("tready low under a valid beat under load");
    if (mode == "dead")
      $display("throughput %s dead: %0d jobs on other dies in the window, %0d codewords a second; %0d jobs on the dead die, %0d timed out, %0d blocked, %0d senses to it",
               env.build.name, other_in_window,
               longint'(real'(other_in_window) * CLOCK_HZ / (window_end - window_start)), lost_jobs,
               timed_out, blocked, flash.dead_senses);
    if (flash.timeouts_expected != flash.dead_senses)
      $display("throughput %s %s: %0d packets held past the expiry of their transfers in the port queues",
               env.build.name, label, flash.timeouts_expected - flash.dead_senses);

    // a build with another slot count than the shipped ones is measured, not held to the target
    if (!env.build.shipped)
      $display("throughput %s %s: no target for a build that is not shipped", env.build.name, label);
    else if (cycles_per > target_cycles)
      tb_error($sformatf("%0.1f cycles a codeword in steady state, the target allows %0.1f", cycles_per,
                         target_cycles));
    if (window_samples == 0) tb_error("slot occupancy never sampled in the window");
    if (mode == "dead") require({"sense to the dead die", "dead die blocked"});
    if (mode != "snr") require({"load frame ran the whole budget"});
    check_loads(label, decoded);

    // Few claimed frames meet another core's load, and only the long form claims enough of them
    // to be held to it.
    if (require_met) require({"load met calibration reads"});
    if (mode == "cal") cal_tests.check_counts("after the load");
    env.check_counters();
  endtask

  // every tag busy while firmware leaves the completion ring full
  task tags_full();
    ks_job jobs[$];
    ks_job refill[$];
    ks_job busy;
    bit [31:0] value;
    longint unsigned start;
    int ring = 8;

    env.reset(10);
    fw.check_reset_values();
    fw.model_defaults();
    void'(ks_code_make_test(2, KS_TEST_SMALL, 1));
    fw.load_code(1, 2);
    fw.setup_rings(env.sq_base, 5, env.cq_base, 3);
    fw.cq_hold = 1;
    fork
      fw.reaper();
    join_none
    mem.set_busy();
    flash.set_busy();

    for (int tag = 0; tag < env.build.tags; tag++) jobs.push_back(env.new_job(tag, 1));
    fw.submit(jobs);
    start = cycle;
    while (sb.completions < ring - 1 && cycle - start < 400000) @(posedge env.vif.clk);
    repeat (2000) @(posedge env.vif.clk);
    if (sb.completions != ring - 1)
      tb_error($sformatf("%0d completions written into a ring of %0d", sb.completions, ring));

    // the reaped tags go out again, so every tag is busy and no completion can leave
    foreach (jobs[i]) if (jobs[i].completed) refill.push_back(env.new_job(jobs[i].tag, 1));
    busy = env.new_job(refill.size() > 0 ? refill[0].tag : 0, 1);
    refill.push_back(busy);
    fw.submit(refill);
    start = cycle;
    do fw.read_ok(R_SQ_HEAD, value); while (value != fw.sq_tail && cycle - start < 20000);
    repeat (200) @(posedge env.vif.clk);
    fw.read_ok(R_JOBS_ACCEPTED, value);
    if (value != sb.accepted) tb_error($sformatf("JOBS_ACCEPTED %0d, expected %0d", value, sb.accepted));
    fw.read_ok(R_CQ_TAIL, value);
    if (value != ring - 1) tb_error($sformatf("CQ_TAIL %0d with the ring full", value));
    fw.read_ok(R_STATUS, value);
    if (value[2]) tb_error("STATUS reads IDLE with every tag busy");
    if (sb.active.num() == env.build.tags && sb.cq_tail == ring - 1 && sb.cq_head_written == 0)
      sb.hit("all tags in flight with the completion ring full");

    fw.cq_hold = 0;
    fw.advance_head();
    env.wait_done(600000);
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    require({"all tags in flight with the completion ring full", "reject cause 2", "completion ring wrap"});
    env.check_counters();
  endtask
endclass
