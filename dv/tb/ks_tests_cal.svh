class ks_tests_cal;
  ks_env env;
  ks_firmware fw;
  ks_flash_backend flash;
  ks_host_memory mem;
  ks_scoreboard sb;
  ks_cal_scoreboard cal;

  // weak patterns as sure as strong ones, which the TLC channel punishes
  int poor_table[8] = '{12, 0, 10, -10, 10, -10, 0, -12};
  int reset_table[8] = '{12, 0, 3, -3, 3, -3, 0, -12};

  bit watching;
  int packets_ended;
  longint unsigned packet_end;

  function new(ks_env env_value);
    env = env_value;
    fw = env.fw;
    flash = env.flash;
    mem = env.mem;
    sb = env.sb;
    cal = sb.cal;
  endfunction

  function bit handles(string name);
    return name inside {"cal_swap", "cal_lock", "cal_crc_fail", "cal_excluded", "cal_code_swap",
                        "cal_reset_count", "cal_reset_derive", "cal_full_slots", "cal_threshold",
                        "cal_during_derive", "cal_clear", "cal_busy_settings", "cal_wait_threshold",
                        "cal_held_frames", "cal_clear_count_edge", "cal_take_edge"};
  endfunction

  task run(string name);
    case (name)
      "cal_swap": swap_test();
      "cal_lock": lock_test();
      "cal_crc_fail": crc_fail_test();
      "cal_excluded": excluded_test();
      "cal_code_swap": code_swap_test();
      "cal_reset_count": reset_test(0);
      "cal_reset_derive": reset_test(1);
      "cal_full_slots": full_slots_test();
      "cal_threshold": threshold_test();
      "cal_during_derive": during_derive_test();
      "cal_clear": clear_test();
      "cal_busy_settings": busy_settings_test();
      "cal_wait_threshold": wait_threshold_test();
      "cal_held_frames": held_frames_test();
      "cal_clear_count_edge": clear_count_edge_test();
      "cal_take_edge": take_edge_test();
      default: tb_error($sformatf("unknown calibration test %s", name));
    endcase
  endtask

  // bring-up and registers

  function void model_defaults();
    fw.model_defaults();
    void'(ks_reg_set(KS_REG_CAL_FRAME_THRESHOLD, 0));
  endfunction

  task check_reset_values(string when);
    fw.expect_reg(R_CAL_CTRL, 0, {"CAL_CTRL ", when});
    fw.expect_reg(R_CAL_MIN_COUNT, 4096, {"CAL_MIN_COUNT ", when});
    fw.expect_reg(R_CAL_SCALE, 6, {"CAL_SCALE ", when});
    fw.expect_reg(R_CAL_FRAME_THRESHOLD, 0, {"CAL_FRAME_THRESHOLD ", when});
    fw.expect_reg(R_CAL_STATUS, 0, {"CAL_STATUS ", when});
    fw.expect_reg(R_CAL_COUNT_SELECT, 0, {"CAL_COUNT_SELECT ", when});
    fw.expect_reg(R_CAL_COUNT, 0, {"CAL_COUNT ", when});
    fw.expect_reg(R_CAL_FRAMES, 0, {"CAL_FRAMES ", when});
    fw.expect_reg(R_LLR_LOCK, 0, {"LLR_LOCK ", when});
    fw.expect_reg(R_LLR_STATUS, 0, {"LLR_STATUS ", when});
  endtask

  task enable_interrupt();
    fw.irq_enable |= IRQ_CALIBRATION;
    fw.write_ok(R_IRQ_ENABLE, fw.irq_enable);
  endtask

  task bring_up(bit default_code = 0);
    env.bring_up(default_code, 1);
    cal.ends_seen = fw.irq_seen[4];
    if (!watching) begin
      watching = 1;
      fork
        watch_packets();
      join_none
    end
    model_defaults();
    check_reset_values("after reset");
    enable_interrupt();
  endtask

  task set_enable(bit on);
    if (on) begin
      cal.enabled_since_reset = 1;
      sb.hit("cal enabled");
    end
    cal.enabled = on;
    fw.write_ok(R_CAL_CTRL, on);
    fw.expect_reg(R_CAL_CTRL, on, "CAL_CTRL read back");
  endtask

  task set_min_count(int unsigned value);
    fw.write_ok(R_CAL_MIN_COUNT, value);
    fw.expect_reg(R_CAL_MIN_COUNT, value, "CAL_MIN_COUNT read back");
    void'(ks_reg_set(KS_REG_CAL_MIN_COUNT, value));
  endtask

  task set_scale(int value);
    fw.write_ok(R_CAL_SCALE, value);
    fw.expect_reg(R_CAL_SCALE, value & 'hFF, "CAL_SCALE read back");
    void'(ks_reg_set(KS_REG_CAL_SCALE, value & 'hFF));
  endtask

  task set_frame_threshold(int value);
    fw.write_ok(R_CAL_FRAME_THRESHOLD, value);
    fw.expect_reg(R_CAL_FRAME_THRESHOLD, value & 'hFFFF, "CAL_FRAME_THRESHOLD read back");
    if (ks_cal_threshold_write(value)) begin
      cal.threshold_reached++;
      sb.hit("cal derivation started by a threshold write");
    end
  endtask

  // readback against the model

  function void derivation_ends();
    cal.derivation_ends(fw.irq_seen[4]);
  endfunction

  // the model's derivation from a write of DERIVE to the take
  function int unsigned model_derive(string when);
    if (!ks_cal_derive_start()) tb_error($sformatf("%s: the model still has a derivation busy", when));
    return ks_cal_derive_take();
  endfunction

  task check_counts(string when);
    bit [31:0] value;
    int wrong = 0;
    derivation_ends();
    fw.read_ok(R_CAL_STATUS, value);
    if (value[1]) tb_error($sformatf("%s: CAL_STATUS %h shows a claimed frame with no job in flight", when, value));
    if (value[0] != ks_cal_busy())
      tb_error($sformatf("%s: CAL_STATUS %h, BUSY where the model has %0s derivation busy", when, value,
                         ks_cal_busy() ? "a" : "no"));
    if (value[31:16] != ks_cal_frames_since())
      tb_error($sformatf("%s: CAL_STATUS frames since the last derivation %0d, model %0d", when,
                         value[31:16], ks_cal_frames_since()));
    fw.read_ok(R_CAL_FRAMES, value);
    if (value != ks_cal_frames())
      tb_error($sformatf("%s: CAL_FRAMES %0d, model %0d", when, value, ks_cal_frames()));
    for (int c = 0; c < 32; c++)
      for (int p = 0; p < 8; p++)
        for (int b = 0; b < 2; b++) begin
          fw.write_ok(R_CAL_COUNT_SELECT, c | (p << 5) | (b << 8));
          fw.read_ok(R_CAL_COUNT, value);
          if (value != ks_cal_count(c, p, b)) begin
            if (wrong < 8)
              tb_error($sformatf("%s: count of class %0d pattern %0d bit %0d is %0d, model %0d", when, c,
                                 p, b, value, ks_cal_count(c, p, b)));
            wrong++;
          end
        end
    if (wrong > 8) tb_error($sformatf("%s: %0d of 512 counts differ from the model", when, wrong));
    sb.hit("cal counts read back");
    check_track(when);
  endtask

  // A class whose move the registers show done is served in the model before it is compared. A
  // move still running shows pending in both.
  task check_track(string when);
    bit [31:0] value;
    int anchor;
    bit [31:0] state;
    for (int c = 0; c < 32; c++) begin
      fw.write_ok(R_TRACK_SELECT, c);
      fw.read_ok(R_TRACK_STATE, value);
      if (sb.track.pending[c] && !(value & TRACK_STATE_PENDING)) begin
        sb.track.serve(c, cycle);
        fw.read_ok(R_TRACK_STATE, value);
      end
      anchor = ks_track_anchor(c);
      state = anchor == TRACK_NO_ANCHOR ? 0 : TRACK_STATE_SET | (anchor & 'hFF);
      if (ks_track_pending(c)) state |= TRACK_STATE_PENDING;
      if (value != state)
        tb_error($sformatf("%s: TRACK_STATE of class %0d is %h, model %h", when, c, value, state));
      fw.read_ok(R_TRACK_LOW, value);
      if (value != ks_track_low(c))
        tb_error($sformatf("%s: TRACK_LOW of class %0d is %0d, model %0d", when, c, value, ks_track_low(c)));
      fw.read_ok(R_TRACK_HIGH, value);
      if (value != ks_track_high(c))
        tb_error($sformatf("%s: TRACK_HIGH of class %0d is %0d, model %0d", when, c, value, ks_track_high(c)));
      fw.read_ok(R_TRACK_OFFSET + 16'(4 * c), value);
      if (value[7:0] != 8'(ks_track_offset(c)))
        tb_error($sformatf("%s: TRACK_OFFSET%0d is %h, model %0d", when, c, value, ks_track_offset(c)));
    end
    fw.read_ok(R_TRACK_MOVES, value);
    if (value != ks_track_moves())
      tb_error($sformatf("%s: TRACK_MOVES %0d, model %0d", when, value, ks_track_moves()));
    sb.hit("track state read back");
  endtask

  function bit [31:0] table_word(int die_class, int half);
    bit [31:0] word = 0;
    for (int e = 0; e < 4; e++) word[8*e+:7] = 7'(ks_llr_table_get(die_class, 4 * half + e));
    return word;
  endfunction

  task check_tables(string when);
    bit [31:0] value;
    for (int c = 0; c < 32; c++)
      for (int copy = 1; copy >= 0; copy--) begin
        fw.write_ok(R_LLR_READ_SELECT, c | (copy << 8));
        for (int half = 0; half < 2; half++) begin
          fw.read_ok(half ? R_LLR_READ1 : R_LLR_READ0, value);
          if (value != table_word(c, half))
            tb_error($sformatf("%s: %s table of class %0d, LLR_READ%0d %h, model %h", when,
                               copy ? "shadow" : "active", c, half, value, table_word(c, half)));
        end
      end
  endtask

  // firmware's own class write, lock already held
  task write_class(int die_class, int entries[8]);
    bit [31:0] word0 = 0;
    bit [31:0] word1 = 0;
    for (int e = 0; e < 4; e++) begin
      word0[8*e+:7] = 7'(entries[e]);
      word1[8*e+:7] = 7'(entries[e+4]);
    end
    fw.write_ok(R_LLR_DATA0, word0);
    fw.write_ok(R_LLR_DATA1, word1);
    fw.write_ok(R_LLR_CLASS, die_class);
  endtask

  task wait_llr_idle(string when);
    bit [31:0] status;
    longint unsigned start = cycle;
    do begin
      fw.read_ok(R_LLR_STATUS, status);
      yield_csr();
    end while (status != 0 && cycle - start < 50000 && env.vif.rst_n);
    if (status != 0) tb_error($sformatf("%s: LLR_STATUS %h, the swap never completed", when, status));
  endtask

  // a derivation already started: its interrupt, the end of BUSY and the swap
  task wait_derivation_end(int irqs_before, string when, output bit ended);
    bit [31:0] status;
    longint unsigned start = cycle;
    ended = 0;
    do begin
      fw.read_ok(R_CAL_STATUS, status);
      yield_csr();
    end while (status[0] && cycle - start < 50000);
    if (status[0]) begin
      tb_error($sformatf("%s: derivation still busy after %0d cycles", when, cycle - start));
      return;
    end
    while (fw.irq_seen[4] == irqs_before && cycle - start < 60000) @(posedge env.vif.clk);
    if (fw.irq_seen[4] == irqs_before) tb_error($sformatf("%s: no CALIBRATION interrupt", when));
    else sb.hit("cal interrupt");
    derivation_ends();
    wait_llr_idle(when);
    ended = 1;
  endtask

  task finish_derivation(int irqs_before, string when);
    bit ended;
    wait_derivation_end(irqs_before, when, ended);
    if (ended) check_tables(when);
  endtask

  task derive(string when, output int unsigned derived);
    int irqs = fw.irq_seen[4];
    bit [31:0] status;
    derived = model_derive(when);
    fw.write_ok(R_CAL_CTRL, CAL_DERIVE | cal.enabled);
    fw.read_ok(R_CAL_STATUS, status);
    if (status[0]) sb.hit("cal busy");
    if (status[31:16] != 0) tb_error($sformatf("%s: CAL_STATUS %h, frames since the derivation not 0", when, status));
    sb.hit("cal derive");
    finish_derivation(irqs, when);
    if (derived != 0) sb.hit("cal swap");
  endtask

  // jobs

  function ks_job class_job(int tag, int snr_mdb);
    ks_job job = env.new_job(tag, 1);
    job.channel = '{2, 6};
    job.die = '{1, 3};
    job.channel_kind = KS_CH_TLC;
    job.snr_mdb = snr_mdb;
    job.iterations = 20;
    job.passes = 1;
    return job;
  endfunction

  function bit corrected(ks_job job);
    int status = ks_job_field(job.model, KS_JF_STATUS);
    return (status inside {ST_CORRECTED, ST_CORRECTED_SINGLE}) ||
           (status == ST_HOST_ERROR && ks_job_field(job.model, KS_JF_CONVERGED) && ks_dec_crc_ok(job.frame));
  endfunction

  // polling leaves the register bus free for a cycle, so the interrupt service is not starved
  task yield_csr();
    repeat (2) @(posedge env.vif.clk);
  endtask

  // one job alone: calibration is free at its dispatch, so a corrected frame must be counted
  task run_alone(ks_job job);
    bit [31:0] status;
    bit claimed = 0;
    fw.read_ok(R_CAL_STATUS, status);
    if (status[1]) tb_error($sformatf("%s: a frame is still claimed before the job is submitted", job.name()));
    fw.submit_one(job);
    while (!job.completed) begin
      fw.read_ok(R_CAL_STATUS, status);
      if (status[1]) claimed = 1;
      yield_csr();
    end
    env.wait_done();
    if (claimed) sb.hit("cal claim");
    if (cal.enabled && corrected(job) && !job.calibrated)
      tb_error($sformatf("%s: corrected with calibration enabled and free, but not CALIBRATED", job.name()));
  endtask

  // one fixed frame of the default code, so every copy decodes alike
  function ks_job default_frame_job(int tag);
    ks_job job = env.new_job(tag, 0);
    job.channel = '{2, 6};
    job.die = '{1, 3};
    job.block = '{100, 200};
    job.page = '{7, 7};
    job.seed = 32'h4B53_0C01;
    job.snr_mdb = 9000;
    job.iterations = 20;
    return job;
  endfunction

  // claim start and length by polling CAL_STATUS, or return once the claim has lasted stop_after cycles
  task claim_window(ks_job job, longint unsigned stop_after, output longint unsigned rise,
                    output longint unsigned duration);
    bit [31:0] status;
    longint unsigned last = 0;
    rise = 0;
    duration = 0;
    while (!job.completed) begin
      fw.read_ok(R_CAL_STATUS, status);
      yield_csr();
      if (status[1]) begin
        if (rise == 0) rise = cycle;
        last = cycle;
        if (stop_after != 0) begin
          while (cycle < rise + stop_after) @(posedge env.vif.clk);
          return;
        end
      end
    end
    if (rise != 0) duration = last - rise;
  endtask

  function real mean_iterations(ks_job jobs[$]);
    int total = 0;
    foreach (jobs[i]) total += ks_job_field(jobs[i].model, KS_JF_ITERATIONS);
    return jobs.size() ? real'(total) / jobs.size() : 0.0;
  endfunction

  function int corrected_count(ks_job jobs[$]);
    int count = 0;
    foreach (jobs[i]) count += corrected(jobs[i]);
    return count;
  endfunction

  task require(string names[$]);
    foreach (names[i]) if (sb.hits(names[i]) == 0) tb_error($sformatf("cover point not reached: %s", names[i]));
  endtask

  // tests

  // a poor class table, then the derived one on the same channel
  task swap_test();
    ks_job poor_jobs[$];
    ks_job derived_jobs[$];
    int unsigned derived;
    real mean_before;
    real mean_after;
    bring_up();
    fw.set_llr_class(5, poor_table);
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 5);
    check_tables("poor table written");

    set_enable(1);
    for (int i = 0; i < 24; i++) begin
      ks_job job = class_job(i, 5000);
      run_alone(job);
      poor_jobs.push_back(job);
    end
    set_enable(0);
    check_counts("after counting");

    derive("derivation of class 5", derived);
    if (!derived[5]) tb_error($sformatf("class 5 not derived (mask %h)", derived));
    if (derived & ~32'h20) tb_error($sformatf("classes other than 5 derived (mask %h)", derived));

    for (int i = 0; i < 24; i += 4) begin
      ks_job batch[$];
      for (int j = 0; j < 4; j++) batch.push_back(class_job(i + j, 5000));
      fw.submit(batch);
      env.wait_done();
      foreach (batch[j]) derived_jobs.push_back(batch[j]);
    end
    check_counts("after the derived table");

    mean_before = mean_iterations(poor_jobs);
    mean_after = mean_iterations(derived_jobs);
    $display("calibration: mean iterations %0.2f with the poor table (%0d of %0d corrected), %0.2f with the derived table (%0d of %0d corrected)",
             mean_before, corrected_count(poor_jobs), poor_jobs.size(), mean_after, corrected_count(derived_jobs),
             derived_jobs.size());
    if (mean_after >= mean_before) tb_error("the derived table does not lower the mean iterations");
    require({"cal claim", "cal count", "cal derive", "cal swap", "cal interrupt"});
    env.check_counters();
  endtask

  // firmware and calibration contend for the shadow tables
  task lock_test();
    ks_job background[$];
    int table_a[8] = '{20, 0, 6, -6, 6, -6, 0, -20};
    int table_b[8] = '{30, 1, 2, -2, 2, -2, -1, -30};
    int table_c[8] = '{9, 0, 4, -4, 4, -4, 0, -9};
    int irqs;
    int refused = 0;
    bit [31:0] value;
    bit [31:0] llr_status;
    int unsigned derived;
    bring_up();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 5);
    set_enable(1);
    for (int i = 0; i < 6; i++) run_alone(class_job(i, 7000));
    set_enable(0);
    check_counts("after counting");

    // firmware holds the tables first, so the derivation waits
    fw.write_ok(R_LLR_LOCK, 1);
    fw.expect_reg(R_LLR_LOCK, 1, "LLR_LOCK taken by firmware");
    irqs = fw.irq_seen[4];
    fw.write_ok(R_CAL_CTRL, CAL_DERIVE);
    void'(ks_cal_derive_start());
    repeat (400) @(posedge env.vif.clk);
    fw.read_ok(R_CAL_STATUS, value);
    if (!value[0]) tb_error($sformatf("CAL_STATUS %h, no derivation waiting while firmware holds the tables", value));
    else sb.hit("cal derivation waits for firmware");
    fw.expect_reg(R_LLR_STATUS, 0, "LLR_STATUS while firmware holds the tables");
    if (fw.irq_seen[4] != irqs) tb_error("CALIBRATION interrupt before the derivation had the tables");
    write_class(5, table_a);
    write_class(9, table_b);
    fw.write_ok(R_LLR_SWAP, 1);
    for (int e = 0; e < 8; e++) begin
      void'(ks_llr_table_set(5, e, table_a[e]));
      void'(ks_llr_table_set(9, e, table_b[e]));
    end
    derived = ks_cal_derive_take();
    if (derived != 32'h20) tb_error($sformatf("model derives mask %h, the test expects class 5 alone", derived));
    finish_derivation(irqs, "derivation after firmware's swap");
    sb.hit("cal swap");

    // calibration holds the tables and refuses firmware until its swap, with loads running
    for (int i = 0; i < 4; i++) begin
      ks_job job = env.new_job(20 + i, 1);
      job.channel = '{8 + i, 12};
      job.die = '{i, 0};
      background.push_back(job);
    end
    fw.submit(background);
    repeat (200) @(posedge env.vif.clk);
    irqs = fw.irq_seen[4];
    fw.write_ok(R_CAL_CTRL, CAL_DERIVE);
    void'(ks_cal_derive_start());
    do begin
      fw.write_ok(R_LLR_LOCK, 1);
      fw.read_ok(R_LLR_LOCK, value);
      if (!value[0]) begin
        refused++;
        fw.read_ok(R_LLR_STATUS, llr_status);
        if (llr_status == 0) sb.hit("cal lock free after a refusal");
      end
      yield_csr();
    end while (!value[0] && refused < 2000);
    if (refused > 0) sb.hit("cal lock refused");
    fw.read_ok(R_LLR_STATUS, value);
    $display("[%0d] calibration: firmware took the lock after %0d refusals, LLR_STATUS %h", cycle, refused, value);
    fw.read_ok(R_CAL_STATUS, value);
    $display("[%0d] calibration: CAL_STATUS %h", cycle, value);
    if (value[0]) begin
      write_class(5, table_c);
      fw.write_ok(R_LLR_SWAP, 1);
      for (int e = 0; e < 8; e++) void'(ks_llr_table_set(5, e, table_c[e]));
      void'(ks_cal_derive_take());
      finish_derivation(irqs, "derivation after a second firmware swap");
    end else begin
      void'(ks_cal_derive_take());
      write_class(5, table_c);
      fw.write_ok(R_LLR_SWAP, 1);
      for (int e = 0; e < 8; e++) void'(ks_llr_table_set(5, e, table_c[e]));
      if (fw.irq_seen[4] == irqs) begin
        longint unsigned start = cycle;
        while (fw.irq_seen[4] == irqs && cycle - start < 2000) @(posedge env.vif.clk);
        if (fw.irq_seen[4] == irqs) tb_error("no CALIBRATION interrupt for the second derivation");
      end
      derivation_ends();
      wait_llr_idle("firmware swap after calibration's");
      check_tables("firmware swap after calibration's");
    end
    env.wait_done();
    require({"cal derivation waits for firmware", "cal lock refused", "cal swap", "cal interrupt"});
    env.check_counters();
  endtask

  // frames that fail are dropped and free calibration for the next claim
  task crc_fail_test();
    ks_job bad;
    ks_job job;
    int bytes;
    bring_up();
    set_enable(1);
    bytes = ks_code_param(sb.code_slot[1], KS_P_DATA_BYTES);

    // converges to a codeword whose CRC fails, in one and in two passes
    for (int passes = 1; passes <= 2; passes++) begin
      bad = env.new_job(passes, 1);
      bad.frame = ks_frame_new_data(sb.code_slot[1], bad.seed);
      void'(ks_frame_set_data_byte(bad.frame, bytes - 1, ks_frame_data_byte(bad.frame, bytes - 1) ^ 'h5A));
      void'(ks_frame_encode(bad.frame));
      bad.passes = passes;
      run_alone(bad);
      if (ks_job_field(bad.model, KS_JF_STATUS) != ST_UNCORRECTABLE || !(ks_job_field(bad.model, KS_JF_FLAGS) & FL_CRC_FAIL))
        tb_error("the CRC job does not end uncorrectable with CRC_FAIL in the model");
      check_counts("after a frame with a failed CRC");
      run_alone(env.new_job(10 + passes, 1));
      if (ks_cal_frames() != passes) tb_error("the job after the failed CRC was not counted");
    end

    // does not converge
    bad = env.new_job(5, 1);
    bad.snr_mdb = 0;
    bad.iterations = 4;
    run_alone(bad);
    if (corrected(bad)) tb_error("the noisy job corrects, the test needs a failed decode");
    check_counts("after a frame that did not converge");
    job = env.new_job(6, 1);
    run_alone(job);

    // a counted frame whose data write fails still flags the completion
    job = env.new_job(7, 1);
    mem.write_error[(job.dest >> 5) + 1] = 1;
    run_alone(job);
    mem.write_error.delete();
    if (!job.calibrated) tb_error("the host-error job after a counted frame is not CALIBRATED");
    check_counts("after a host error");
    require({"cal claim", "cal count", "crc failure flagged", "cal count of a host error job"});
    env.check_counters();
  endtask

  // one replica fails its sense, so only the other one is counted
  task excluded_test();
    ks_job job;
    bring_up();
    fw.set_die_class(2, 1, 3);
    fw.set_die_class(6, 3, 4);
    set_enable(1);
    for (int replica = 0; replica < 2; replica++) begin
      job = class_job(1 + replica, 9000);
      job.plan[0][replica ^ 1] = PLAN_SENSE_FAIL;
      run_alone(job);
      if (ks_job_field(job.model, KS_JF_EXCLUDED) != (replica ? 1 : 2))
        tb_error($sformatf("%s: model excludes %0d", job.name(), ks_job_field(job.model, KS_JF_EXCLUDED)));
      if (!job.calibrated) tb_error($sformatf("%s: single-replica job not counted", job.name()));
      if (replica == 0 && ks_cal_total(4) != 0) tb_error("the excluded replica's class has counts in the model");
      check_counts($sformatf("after a job with replica %s excluded", replica ? "A" : "B"));
    end

    // both replicas of one class add to the same counts
    fw.set_die_class(6, 3, 3);
    job = class_job(3, 9000);
    run_alone(job);
    check_counts("after two replicas of one class");
    require({"cal count with a replica excluded", "excluded 1", "excluded 2"});
    env.check_counters();
  endtask

  // counted frames of two versions of one code with different lengths
  task code_swap_test();
    ks_job old_jobs[$];
    bit [31:0] accepted;
    longint unsigned start;
    bring_up();
    flash.sense_delay_min = 300;
    flash.sense_delay_max = 900;
    set_enable(1);
    for (int i = 0; i < 6; i++) old_jobs.push_back(env.new_job(i, 1));
    flash.die_sense_delay[old_jobs[5].channel[0] * 8 + old_jobs[5].die[0]] = 8000;
    fw.submit(old_jobs);
    start = cycle;
    do fw.read_ok(R_JOBS_ACCEPTED, accepted); while (accepted < 6 && cycle - start < 20000);
    void'(ks_code_make_test(3, 1, 7));
    fw.load_code(1, 3);
    if (sb.active.num() == 0) tb_error("calibration code swap: no job in flight during the commit");
    env.wait_done();
    flash.die_sense_delay.delete();
    flash.sense_delay_min = 20;
    flash.sense_delay_max = 60;
    for (int i = 0; i < 4; i++) run_alone(env.new_job(10 + i, 1));
    if (!cal.flagged_by_slot.exists(2)) tb_error("no frame of the first code version counted");
    else sb.hit("cal count of the old code");
    if (!cal.flagged_by_slot.exists(3)) tb_error("no frame of the new code version counted");
    else sb.hit("cal count of the new code");
    check_counts("after the code swap");
    require({"cal count of the old code", "cal count of the new code"});
    env.check_counters();
  endtask

  // reset, then a write of ENABLE and a read of CAL_FRAMES from the first cycle after it, taken in
  // the second
  task reset_with_access();
    bit ar_done = 0;
    bit r_done = 0;
    bit aw_done = 0;
    bit w_done = 0;
    bit b_done = 0;
    fw.stop_reaper();
    flash.paused = 1;
    mem.paused = 1;
    env.vif.rst_n <= 0;
    repeat (10) @(posedge env.vif.clk);
    env.drive_idle();
    sb.on_reset();
    cal.ends_seen = fw.irq_seen[4];
    fw.forget();
    model_defaults();
    cal.enabled = 1;
    cal.enabled_since_reset = 1;

    env.vif.rst_n <= 1;
    env.vif.csr_arvalid <= 1;
    env.vif.csr_araddr <= R_CAL_FRAMES;
    env.vif.csr_rready <= 1;
    env.vif.csr_awvalid <= 1;
    env.vif.csr_awaddr <= R_CAL_CTRL;
    env.vif.csr_wvalid <= 1;
    env.vif.csr_wdata <= CAL_ENABLE;
    env.vif.csr_wstrb <= 4'hF;
    env.vif.csr_bready <= 1;
    for (int c = 0; c < 100 && !(r_done && b_done); c++) begin
      @(posedge env.vif.clk);
      if (c == 0 && (env.vif.csr_arready || env.vif.csr_awready || env.vif.csr_wready))
        tb_error("cal access taken in the first cycle after reset");
      if (c == 1 && !(env.vif.csr_arready && env.vif.csr_awready && env.vif.csr_wready))
        tb_error("cal access not taken in the second cycle after reset");
      if (env.vif.csr_arvalid && env.vif.csr_arready) begin
        ar_done = 1;
        env.vif.csr_arvalid <= 0;
      end
      if (env.vif.csr_rvalid && env.vif.csr_rready) begin
        r_done = 1;
        env.vif.csr_rready <= 0;
        if (env.vif.csr_rdata != 0 || env.vif.csr_rresp != RESP_OKAY)
          tb_error($sformatf("CAL_FRAMES read after reset reads %h (response %0d)",
                             env.vif.csr_rdata, env.vif.csr_rresp));
      end
      if (env.vif.csr_awvalid && env.vif.csr_awready) begin
        aw_done = 1;
        env.vif.csr_awvalid <= 0;
      end
      if (env.vif.csr_wvalid && env.vif.csr_wready) begin
        w_done = 1;
        env.vif.csr_wvalid <= 0;
      end
      if (env.vif.csr_bvalid && env.vif.csr_bready) begin
        b_done = 1;
        env.vif.csr_bready <= 0;
        if (env.vif.csr_bresp != RESP_OKAY) tb_error("CAL_CTRL write after reset refused");
      end
    end
    if (!(ar_done && r_done && aw_done && w_done && b_done))
      tb_error($sformatf("accesses after reset incomplete: ar %0d r %0d aw %0d w %0d b %0d", ar_done,
                         r_done, aw_done, w_done, b_done));
    fw.idle_csr();
    env.drive_idle();
    flash.reset_state();
    mem.clear_traffic();
    flash.paused = 0;
    mem.paused = 0;
    flash.dropped_expected = 0;
    flash.late_responses_sent = 0;
    flash.short_sent = 0;
    flash.long_sent = 0;
    sb.accepted = 0;
    sb.rejected = 0;
    sb.completions = 0;
  endtask

  task check_after_reset();
    ks_job job;
    fw.expect_reg(R_CAL_CTRL, CAL_ENABLE, "CAL_CTRL written after reset");
    fw.expect_reg(R_CAL_STATUS, 0, "CAL_STATUS after reset");
    fw.expect_reg(R_CAL_MIN_COUNT, 4096, "CAL_MIN_COUNT after reset");
    fw.expect_reg(R_CAL_SCALE, 6, "CAL_SCALE after reset");
    fw.expect_reg(R_LLR_LOCK, 0, "LLR_LOCK after reset");
    fw.expect_reg(R_LLR_STATUS, 0, "LLR_STATUS after reset");
    check_counts("after reset");
    check_tables("after reset");
    fw.write_ok(R_LLR_LOCK, 1);
    fw.expect_reg(R_LLR_LOCK, 1, "LLR_LOCK taken after reset");
    fw.write_ok(R_LLR_LOCK, 0);
    fw.expect_reg(R_LLR_LOCK, 0, "LLR_LOCK given back after reset");

    // the first job once the rings are up is claimed
    void'(ks_code_make_test(2, KS_TEST_SMALL, 1));
    fw.load_code(1, 2);
    fw.setup_rings(env.sq_base, 5, env.cq_base, 5);
    fork
      fw.reaper();
    join_none
    enable_interrupt();
    job = env.new_job(1, 1);
    run_alone(job);
    if (!job.calibrated) tb_error("the first job after reset was not counted");
    check_counts("after the first job after reset");
  endtask

  task reset_test(bit deriving);
    ks_job job;
    bit [31:0] status;
    bring_up(!deriving);
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
    set_enable(1);
    for (int i = 0; i < 3; i++) run_alone(class_job(i, 9000));
    check_counts("before the reset");

    if (!deriving) begin
      // the claim of one default-code frame is timed, then the same frame is reset near its end
      int lead[3] = '{24, 60, 120};
      longint unsigned rise;
      longint unsigned duration;
      longint unsigned held;
      job = default_frame_job(9);
      fw.submit_one(job);
      claim_window(job, 0, rise, duration);
      env.wait_done();
      if (!job.calibrated || duration == 0) tb_error("the timed default-code frame was not claimed and counted");
      check_counts("after the timed frame");
      $display("calibration: a default-code frame is claimed for %0d cycles", duration);

      foreach (lead[i]) begin
        job = default_frame_job(10 + i);
        fw.submit_one(job);
        claim_window(job, duration - lead[i], rise, held);
        if (job.completed) tb_error($sformatf("frame completed before the reset %0d cycles ahead of its count end", lead[i]));
        else sb.hit("cal reset while counting");
        reset_with_access();
        check_after_reset();
        void'(ks_code_load_default(0));
        fw.load_code(0, 0);
      end
    end else begin
      // every class passes, so the derivation writes all 32
      set_min_count(0);
      fw.write_ok(R_LLR_LOCK, 1);
      fw.write_ok(R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE);
      fw.read_ok(R_CAL_STATUS, status);
      if (!status[0]) tb_error($sformatf("CAL_STATUS %h, no derivation waiting at the reset", status));
      else sb.hit("cal reset while a derivation waits");
      reset_with_access();
      check_after_reset();

      // again with the derivation running
      set_enable(1);
      for (int i = 0; i < 2; i++) run_alone(class_job(10 + i, 9000));
      set_min_count(0);
      fw.write_ok(R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE);
      repeat (2) @(posedge env.vif.clk);
      sb.hit("cal reset while deriving");
      reset_with_access();
      check_after_reset();
    end
    if (deriving) require({"cal count", "cal reset while a derivation waits", "cal reset while deriving"});
    else require({"cal count", "cal claim", "cal reset while counting"});
    env.check_counters();
  endtask

  // every slot holds a frame while the claimed one is counted
  task full_slots_test();
    int batch_size = env.build.cores == 1 ? 12 : 48;
    int full = 0;
    int no_slot = 0;
    int unsigned derived;
    int derived_rounds = 0;
    bring_up();
    mem.set_busy();
    set_enable(1);
    for (int round = 0; round < 3; round++) begin
      ks_job batch[$];
      for (int i = 0; i < batch_size; i++) begin
        ks_job job = env.new_job(i, 1);
        job.channel_kind = KS_CH_TLC;
        job.snr_mdb = 6000;
        job.iterations = 20;
        batch.push_back(job);
      end
      fw.submit(batch);
      while (sb.outstanding() > 0) begin
        bit [31:0] status;
        bit [31:0] slots;
        fw.read_ok(R_CAL_STATUS, status);
        fw.read_ok(R_SLOTS_FREE, slots);
        if (slots == 0) no_slot++;
        if (status[1] && slots == 0) full++;
        yield_csr();
      end
      env.wait_done();
      check_counts($sformatf("after round %0d", round));
      derive($sformatf("derivation after round %0d", round), derived);
      if (derived != 0) derived_rounds++;
    end
    $display("calibration: %0d samples with no free slot, %0d of them with a claimed frame", no_slot, full);
    $display("calibration: %0d of 3 derivations changed a class", derived_rounds);
    if (derived_rounds == 0) tb_error("no derivation of the full-slot rounds changed a class");
    if (full > 0) sb.hit("cal count with every slot in use");
    require({"cal count with every slot in use", "cal count"});
    env.check_counters();
  endtask

  // the frame threshold starts derivations, CLEAR empties the counts
  task threshold_test();
    int derivations = 0;
    int irqs;
    bring_up();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
    set_min_count(2048);
    set_scale(9);
    set_frame_threshold(3);
    set_enable(1);
    for (int i = 0; i < 7; i++) begin
      int reached = cal.threshold_reached;
      irqs = fw.irq_seen[4];
      run_alone(class_job(i, 9000));
      if (cal.threshold_reached != reached) begin
        void'(ks_cal_derive_take());
        derivations++;
        sb.hit("cal frame threshold");
        finish_derivation(irqs, $sformatf("derivation at frame threshold %0d", derivations));
      end else begin
        repeat (200) @(posedge env.vif.clk);
        if (fw.irq_seen[4] != irqs) tb_error("CALIBRATION interrupt below the frame threshold");
        check_tables("below the frame threshold");
      end
      check_counts($sformatf("after threshold job %0d", i));
    end
    if (derivations != 2) tb_error($sformatf("%0d derivations from 7 frames at threshold 3", derivations));

    fw.write_ok(R_CAL_CTRL, CAL_CLEAR | CAL_ENABLE);
    fw.expect_reg(R_CAL_CTRL, CAL_ENABLE, "CAL_CTRL after CLEAR");
    void'(ks_cal_clear());
    sb.hit("cal clear");
    check_counts("after CLEAR");
    check_tables("after CLEAR");
    run_alone(class_job(8, 9000));
    check_counts("after a job following CLEAR");
    require({"cal frame threshold", "cal clear", "cal interrupt"});
    env.check_counters();
  endtask
  // derivations that meet counts, CLEAR and register writes

  function void save_tables(output int tables[32][8]);
    foreach (tables[c, e]) tables[c][e] = ks_llr_table_get(c, e);
  endfunction

  function void restore_tables(int tables[32][8]);
    foreach (tables[c, e]) void'(ks_llr_table_set(c, e, tables[c][e]));
  endfunction

  function bit tables_differ(int first[32][8], int second[32][8]);
    foreach (first[c, e]) if (first[c][e] != second[c][e]) return 1;
    return 0;
  endfunction

  // the model's tables if a derivation took the tables now, with the model left as it was
  function void tables_if_derived(output int tables[32][8]);
    int kept[32][8];
    save_tables(kept);
    void'(ks_cal_derive_tables());
    save_tables(tables);
    restore_tables(kept);
  endfunction

  // the model's count of a flagged frame, as the scoreboard makes it at the completion
  function void model_count(ks_job job);
    if (ks_cal_count_frame_tracked(job.code_slot, job.frame, ks_job_field(job.model, KS_JF_DIE_CLASS_A),
                                   ks_job_field(job.model, KS_JF_WEIGHT_A), ks_sense_record(job.sense_offsets[0]),
                                   ks_job_field(job.model, KS_JF_DIE_CLASS_B),
                                   ks_job_field(job.model, KS_JF_WEIGHT_B), ks_sense_record(job.sense_offsets[1])) < 0)
      tb_error($sformatf("%s: model refused to count the frame", job.name()));
    sb.track.after_count(job);
  endfunction

  // one fixed frame of the test code on the dies of class_job, so every copy decodes alike
  function ks_job fixed_class_job(int tag);
    ks_job job = class_job(tag, 9000);
    job.block = '{300, 400};
    job.page = '{11, 11};
    job.seed = 32'h4B53_0D01;
    return job;
  endfunction

  task claim_duration(ks_job job, string what, output longint unsigned duration);
    longint unsigned rise;
    fw.submit_one(job);
    claim_window(job, 0, rise, duration);
    env.wait_done();
    if (!job.calibrated || duration == 0) tb_error($sformatf("the timed %s was not claimed and counted", what));
    $display("calibration: the %s is claimed for %0d cycles", what, duration);
  endtask

  task wait_tables_taken(string when, output bit taken);
    bit [31:0] status;
    longint unsigned start = cycle;
    do fw.read_ok(R_LLR_STATUS, status); while (!status[1] && cycle - start < 2000);
    taken = status[1];
    if (!taken) tb_error($sformatf("%s: calibration never seen holding the shadow tables", when));
  endtask

  task start_waiting_derivation(string when);
    bit [31:0] status;
    fw.write_ok(R_LLR_LOCK, 1);
    fw.expect_reg(R_LLR_LOCK, 1, {"LLR_LOCK taken by firmware ", when});
    fw.write_ok(R_CAL_CTRL, CAL_DERIVE | cal.enabled);
    if (!ks_cal_derive_start()) tb_error($sformatf("%s: the model still has a derivation busy", when));
    sb.hit("cal derive");
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error($sformatf("%s: CAL_STATUS %h, no derivation waiting for firmware's lock", when, status));
    if (status[31:16] != ks_cal_frames_since())
      tb_error($sformatf("%s: CAL_STATUS %h, frames since the derivation started %0d, model %0d", when, status,
                         status[31:16], ks_cal_frames_since()));
  endtask

  // Firmware's lock holds the derivation back until lead cycles before the measured end of the
  // fixed frame's claim, so the frame's CRC passes while the tables are held. A read is judged only
  // if LLR_STATUS still shows the tables held after it, and only within judge_for cycles of the take
  // where a second derivation can follow the first too closely for polling to see the gap.
  task derive_over_frame(ks_job job, longint unsigned duration, int clear_after, longint unsigned judge_for,
                         string when, output bit held, output bit cleared, output longint unsigned hold);
    bit [31:0] status;
    bit [31:0] frames;
    bit [31:0] value;
    bit [31:0] frames_read;
    bit [31:0] status_read;
    bit taken;
    bit written;
    int lead = duration > 500 ? 250 : int'(duration / 2);
    longint unsigned rise;
    longint unsigned elapsed;
    longint unsigned take;
    held = 0;
    cleared = 0;
    hold = 0;

    fw.submit_one(job);
    claim_window(job, duration - lead, rise, elapsed);
    if (rise == 0 || job.completed) begin
      tb_error($sformatf("%s: the fixed frame completed before the derivation could take the tables", when));
      return;
    end
    fw.read_ok(R_CAL_FRAMES, frames);
    fw.write_ok(R_LLR_LOCK, 0);
    wait_tables_taken(when, taken);
    if (!taken) return;
    take = cycle;
    fw.read_ok(R_CAL_FRAMES, value);
    if (value != frames) begin
      tb_error($sformatf("%s: CAL_FRAMES %0d once the tables were taken, %0d just before (claim at %0d, take at %0d)",
                         when, value, frames, rise, take));
      return;
    end
    if (job.completed) tb_error($sformatf("%s: the fixed frame completed before the derivation took the tables", when));
    void'(ks_cal_derive_take());

    // nothing of the frame may show while the tables are held
    while (cycle - take < 5000) begin
      bit in_window;
      written = job.written_bytes != 0;
      fw.read_ok(R_LLR_STATUS, status);
      if (!status[1]) break;
      hold = cycle - take;
      in_window = judge_for == 0 || cycle - take < judge_for;

      // data written while the tables are still held means the CRC passed after the take
      if (written && !held && in_window) begin
        held = 1;
        sb.hit("cal frame held by a derivation");
      end

      if (clear_after >= 0 && !cleared && cycle - take >= clear_after) begin
        fw.write_ok(R_CAL_CTRL, CAL_CLEAR | cal.enabled);
        fw.read_ok(R_CAL_STATUS, status);
        if (!status[0]) begin
          tb_error($sformatf("%s: derivation no longer busy when CLEAR was written", when));
          return;
        end
        cleared = 1;
        void'(ks_cal_clear());
        sb.hit("cal clear during a derivation");
      end

      fw.read_ok(R_CAL_FRAMES, frames_read);
      fw.read_ok(R_CAL_STATUS, status_read);
      fw.read_ok(R_LLR_STATUS, status);
      if (!status[1]) break;
      hold = cycle - take;
      if (judge_for == 0 || cycle - take < judge_for) begin
        if (frames_read != ks_cal_frames())
          tb_error($sformatf("%s: CAL_FRAMES %0d while the derivation holds the tables, model %0d", when,
                             frames_read, ks_cal_frames()));
        if (status_read[31:16] != ks_cal_frames_since())
          tb_error($sformatf("%s: frames since the last derivation %0d while the tables are held, model %0d",
                             when, status_read[31:16], ks_cal_frames_since()));
      end
      yield_csr();
    end
    if (!held)
      tb_error($sformatf("%s: the frame was not written while the derivation held the tables (claim at %0d, take at %0d)",
                         when, rise, take));
    if (clear_after >= 0 && !cleared) tb_error($sformatf("%s: the derivation ended before CLEAR was due", when));
    env.wait_done();
    if (!job.calibrated) tb_error($sformatf("%s: %s claimed and corrected, but not CALIBRATED", when, job.name()));
  endtask

  // frames held by a derivation, and the frame threshold they reach
  task during_derive_test();
    ks_job job;
    int first[32][8];
    int second[32][8];
    int irqs;
    int reached;
    bit held;
    bit cleared;
    longint unsigned hold;
    longint unsigned duration;
    longint unsigned start;
    bit [31:0] status;
    bring_up();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
    set_min_count(2048);
    set_scale(9);
    set_enable(1);
    for (int i = 0; i < 3; i++) run_alone(class_job(i, 9000));
    claim_duration(fixed_class_job(3), "fixed test-code frame", duration);
    check_counts("before the derivations");

    // one frame held, no threshold
    start_waiting_derivation("first derivation");
    irqs = fw.irq_seen[4];
    job = fixed_class_job(4);
    derive_over_frame(job, duration, -1, 0, "first derivation", held, cleared, hold);
    if (hold < 120)
      tb_error($sformatf("the first derivation was seen holding the tables for %0d cycles, too few to judge the second",
                         hold));
    if (ks_cal_held_frames() != 1) tb_error($sformatf("%0d frames held in the model, expected 1", ks_cal_held_frames()));
    save_tables(first);
    finish_derivation(irqs, "derivation over a held frame");
    tables_if_derived(second);
    if (!tables_differ(first, second))
      tb_error("the held frame does not change the derived tables, so the test cannot tell it was left out");
    check_counts("after the derivation over a held frame");

    // a frame counted while the derivation waits, then a held one that reaches the threshold
    claim_duration(fixed_class_job(8), "fixed test-code frame with the derived tables", duration);
    start_waiting_derivation("second derivation");
    set_frame_threshold(2);
    irqs = fw.irq_seen[4];
    job = class_job(5, 9000);
    run_alone(job);
    if (!job.calibrated) tb_error("the frame run while the derivation waits was not counted");
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error($sformatf("CAL_STATUS %h, derivation no longer waiting for firmware", status));
    check_counts("a frame counted while the derivation waits");
    sb.hit("cal count while a derivation waits");

    reached = cal.threshold_reached;
    job = fixed_class_job(6);
    derive_over_frame(job, duration, -1, hold - 60, "derivation before the threshold", held, cleared, hold);
    save_tables(first);

    // the held frame is added at the end of the first and starts the second at once
    start = cycle;
    while (fw.irq_seen[4] < irqs + 1 && cycle - start < 20000) @(posedge env.vif.clk);
    derivation_ends();
    if (cal.threshold_reached != reached + 1)
      tb_error("the held frame does not reach the frame threshold in the model");
    save_tables(second);
    if (!tables_differ(first, second))
      tb_error("the derivation started by the held frame gives the tables of the one before it");

    // the two derivations may run back to back with BUSY set throughout
    while (fw.irq_seen[4] < irqs + 2 && cycle - start < 20000) @(posedge env.vif.clk);
    if (fw.irq_seen[4] >= irqs + 2) sb.hit("cal derivation started by a held frame");
    $display("calibration: %0d CALIBRATION interrupts after the held frame reached the threshold",
             fw.irq_seen[4] - irqs);
    finish_derivation(irqs + 1, "derivation started by the held frame");
    check_counts("after the derivation started by the held frame");

    set_frame_threshold(0);
    run_alone(class_job(7, 9000));
    check_counts("after the threshold is cleared");
    require({"cal derive", "cal frame held by a derivation", "cal count while a derivation waits",
             "cal derivation started by a held frame", "cal interrupt"});
    env.check_counters();
  endtask

  // each class of a derivation met by CLEAR holds either table, and the model follows the one read
  task check_either_tables(int previous[32][8], int derived[32][8], string when);
    bit [31:0] value;
    bit [31:0] word;
    int choice[32];
    for (int c = 0; c < 32; c++) begin
      choice[c] = -1;
      for (int copy = 1; copy >= 0; copy--) begin
        int agree = 0;
        fw.write_ok(R_LLR_READ_SELECT, c | (copy << 8));
        for (int option = 0; option < 2; option++) begin
          bit same = 1;
          for (int half = 0; half < 2; half++) begin
            fw.read_ok(half ? R_LLR_READ1 : R_LLR_READ0, value);
            word = 0;
            for (int e = 0; e < 4; e++)
              word[8*e+:7] = 7'(option ? derived[c][4*half+e] : previous[c][4*half+e]);
            if (value != word) same = 0;
          end
          if (same) agree |= 1 << option;
        end
        if (agree == 0)
          tb_error($sformatf("%s: %s table of class %0d is neither its earlier table nor the one derived before CLEAR", when,
                             copy ? "shadow" : "active", c));
        else if (agree != 3) begin
          int option = agree == 2;
          if (choice[c] >= 0 && choice[c] != option)
            tb_error($sformatf("%s: shadow and active tables of class %0d differ after the swap", when, c));
          choice[c] = option;
        end
      end
      if (choice[c] == 1) begin
        sb.hit("cal class derived from counts before CLEAR");
        for (int e = 0; e < 8; e++) void'(ks_llr_table_set(c, e, derived[c][e]));
      end else begin
        if (choice[c] == 0) sb.hit("cal class kept after CLEAR");
        for (int e = 0; e < 8; e++) void'(ks_llr_table_set(c, e, previous[c][e]));
      end
    end
  endtask

  // CLEAR during the count of a claimed frame and during derivations
  task clear_test();
    int lead[3] = '{24, 60, 120};
    int clear_after[3] = '{20, 200, 350};
    int previous[32][8];
    int derived[32][8];
    ks_job job;
    bit held;
    bit cleared;
    int irqs;
    longint unsigned hold;
    longint unsigned duration;
    longint unsigned rise;
    longint unsigned elapsed;
    bit [31:0] status;
    bit [31:0] frames;
    string when;
    bring_up(1);
    fw.set_die_class(2, 1, 2);
    fw.set_die_class(6, 3, 29);
    set_min_count(2048);
    set_scale(9);
    set_enable(1);

    // the claim of a default-code frame lasts as long as it did when timed
    run_alone(class_job(0, 9000));
    job = default_frame_job(1);
    claim_duration(job, "default-code frame", duration);
    check_counts("before CLEAR during a count");
    foreach (lead[i]) begin
      run_alone(class_job(2, 9000));
      job = default_frame_job(3);
      fw.submit_one(job);
      claim_window(job, duration - lead[i], rise, elapsed);
      fw.read_ok(R_CAL_STATUS, status);
      if (!status[1] || job.completed) begin
        tb_error($sformatf("the default-code frame is no longer claimed %0d cycles before its measured end", lead[i]));
        continue;
      end
      fw.write_ok(R_CAL_CTRL, CAL_CLEAR | CAL_ENABLE);
      sb.hit("cal clear while a frame is claimed");
      fw.read_ok(R_CAL_FRAMES, frames);
      if (frames > 1) tb_error($sformatf("CAL_FRAMES %0d right after CLEAR during a count", frames));
      env.wait_done();
      if (!job.calibrated) tb_error($sformatf("%s: claimed and corrected across CLEAR, but not CALIBRATED", job.name()));
      void'(ks_cal_clear());
      fw.read_ok(R_CAL_FRAMES, frames);
      if (frames == 1) begin
        model_count(job);
        sb.hit("cal clear before the frame's counts were added");
      end else if (frames == 0) sb.hit("cal clear after the frame's counts were added");
      check_counts($sformatf("after CLEAR %0d cycles before the end of a count", lead[i]));
    end

    // CLEAR at three points of a derivation that holds a test-code frame
    fw.write_ok(R_CAL_CTRL, CAL_CLEAR | CAL_ENABLE);
    void'(ks_cal_clear());
    foreach (clear_after[i]) begin
      run_alone(class_job(5, 9000));
      claim_duration(fixed_class_job(4), "fixed test-code frame", duration);
      check_counts($sformatf("before derivation %0d", i));
      save_tables(previous);
      tables_if_derived(derived);
      if (!tables_differ(previous, derived)) tb_error("the derivation would change no table, so CLEAR cannot be seen");
      start_waiting_derivation($sformatf("derivation %0d", i));
      irqs = fw.irq_seen[4];
      job = fixed_class_job(7);
      when = $sformatf("CLEAR %0d cycles into a derivation", clear_after[i]);
      derive_over_frame(job, duration, clear_after[i], 0, when, held, cleared, hold);
      finish_derivation_either(irqs, previous, derived, when);

      // the held frame is added after the CLEAR
      if (held) sb.hit("cal frame held over CLEAR");
      check_counts($sformatf("after CLEAR %0d cycles into a derivation", clear_after[i]));

      // tables derived from two frames can fail the next decode, so the reset table returns
      fw.set_llr_class(2, reset_table);
      fw.set_llr_class(29, reset_table);
    end
    require({"cal clear while a frame is claimed", "cal clear during a derivation", "cal frame held over CLEAR",
             "cal class derived from counts before CLEAR", "cal class kept after CLEAR"});
    env.check_counters();
  endtask

  task finish_derivation_either(int irqs_before, int previous[32][8], int derived[32][8], string when);
    bit ended;
    wait_derivation_end(irqs_before, when, ended);
    if (ended) check_either_tables(previous, derived, when);
  endtask

  // CAL_SCALE and CAL_MIN_COUNT written while BUSY, before and after the tables are taken
  task busy_settings_test();
    int previous[32][8];
    int expected[32][8];
    int other[32][8];
    int irqs;
    bit taken;
    bit [31:0] status;
    bring_up();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
    set_min_count(2048);
    set_enable(1);
    for (int i = 0; i < 3; i++) run_alone(class_job(i, 9000));
    check_counts("before the derivations");

    // CAL_SCALE while the derivation waits is used by it
    start_waiting_derivation("scale written while waiting");
    irqs = fw.irq_seen[4];
    tables_if_derived(other);
    set_scale(12);
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error("derivation no longer waiting when CAL_SCALE was written");
    else sb.hit("cal scale written while waiting");
    fw.write_ok(R_LLR_LOCK, 0);
    void'(ks_cal_derive_take());
    save_tables(expected);
    if (!tables_differ(expected, other)) tb_error("scales 6 and 12 derive the same tables, the test cannot tell them apart");
    finish_derivation(irqs, "derivation with CAL_SCALE written while waiting");

    // CAL_SCALE written once the tables are taken waits for the next derivation
    set_scale(5);
    irqs = fw.irq_seen[4];
    fw.write_ok(R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE);
    void'(model_derive("scale written while deriving"));
    sb.hit("cal derive");
    wait_tables_taken("scale written while deriving", taken);
    save_tables(expected);
    set_scale(14);
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error("derivation no longer busy when CAL_SCALE was written");
    else if (taken) sb.hit("cal scale written while deriving");
    tables_if_derived(other);
    if (!tables_differ(expected, other)) tb_error("scales 5 and 14 derive the same tables, the test cannot tell them apart");
    finish_derivation(irqs, "derivation with CAL_SCALE written while deriving");

    derive_now("derivation after CAL_SCALE was written while deriving");

    // CAL_MIN_COUNT while the derivation waits: no class passes
    set_scale(3);
    save_tables(previous);
    tables_if_derived(other);
    if (!tables_differ(previous, other)) tb_error("scales 14 and 3 derive the same tables, the test cannot tell them apart");
    start_waiting_derivation("minimum written while waiting");
    irqs = fw.irq_seen[4];
    set_min_count(32'hFFFF_FFFF);
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error("derivation no longer waiting when CAL_MIN_COUNT was written");
    else sb.hit("cal min count written while waiting");
    fw.write_ok(R_LLR_LOCK, 0);
    if (ks_cal_derive_take() != 0) tb_error("the model derives a class at the largest CAL_MIN_COUNT");
    finish_derivation(irqs, "derivation with CAL_MIN_COUNT written while waiting");

    // CAL_MIN_COUNT written once the tables are taken waits for the next derivation
    irqs = fw.irq_seen[4];
    fw.write_ok(R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE);
    void'(model_derive("minimum written while deriving"));
    sb.hit("cal derive");
    wait_tables_taken("minimum written while deriving", taken);
    set_min_count(2048);
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error("derivation no longer busy when CAL_MIN_COUNT was written");
    else if (taken) sb.hit("cal min count written while deriving");
    finish_derivation(irqs, "derivation with CAL_MIN_COUNT written while deriving");

    derive_now("derivation after CAL_MIN_COUNT was written while deriving");
    require({"cal scale written while waiting", "cal scale written while deriving", "cal min count written while waiting",
             "cal min count written while deriving", "cal interrupt"});
    env.check_counters();
  endtask

  task derive_now(string when);
    int unsigned derived;
    derive(when, derived);
    check_counts(when);
  endtask

  // one frame counted while firmware's lock holds a derivation back
  task count_while_waiting(ks_job job, int irqs, string when);
    bit [31:0] status;
    run_alone(job);
    if (!job.calibrated) tb_error($sformatf("%s: %s was not counted", when, job.name()));
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0]) tb_error($sformatf("%s: CAL_STATUS %h, the derivation no longer waits", when, status));
    fw.expect_reg(R_LLR_STATUS, 0, {"LLR_STATUS ", when});
    if (fw.irq_seen[4] != irqs) tb_error($sformatf("%s: CALIBRATION interrupt while the derivation waits", when));
    check_counts(when);
    sb.hit("cal count while a derivation waits");
  endtask

  task expect_active(int tables[32][8], int die_class, string when);
    bit [31:0] value;
    bit [31:0] word;
    fw.write_ok(R_LLR_READ_SELECT, die_class);
    for (int half = 0; half < 2; half++) begin
      word = 0;
      for (int e = 0; e < 4; e++) word[8*e+:7] = 7'(tables[die_class][4*half+e]);
      fw.read_ok(half ? R_LLR_READ1 : R_LLR_READ0, value);
      if (value != word)
        tb_error($sformatf("%s: active table of class %0d, LLR_READ%0d %h, model %h", when, die_class, half, value, word));
    end
  endtask

  // frames counted while a derivation waits for the lock, reaching the frame threshold and below it
  task wait_threshold_test();
    int without[32][8];
    int first[32][8];
    int second[32][8];
    int irqs;
    int reached;
    bit taken;
    bit [31:0] status;
    longint unsigned take;
    longint unsigned start;
    bring_up();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
    set_min_count(2048);
    set_scale(9);
    set_enable(1);
    for (int i = 0; i < 3; i++) run_alone(class_job(i, 9000));
    check_counts("before the derivations");

    // two frames reach a threshold of 2 while the derivation waits
    start_waiting_derivation("derivation held by the lock");
    irqs = fw.irq_seen[4];
    set_frame_threshold(2);
    tables_if_derived(without);
    reached = cal.threshold_reached;
    count_while_waiting(class_job(3, 9000), irqs, "first frame while the derivation waits");
    count_while_waiting(class_job(4, 9000), irqs, "second frame while the derivation waits");
    if (ks_cal_frames_since() != 2 || cal.threshold_reached != reached)
      tb_error($sformatf("the model has %0d frames since the derivation and %0d starts by the threshold after two frames",
                         ks_cal_frames_since(), cal.threshold_reached - reached));
    else sb.hit("cal threshold reached while a derivation waits");

    void'(ks_cal_derive_take());
    save_tables(first);
    if (!tables_differ(first, without))
      tb_error("the frames counted while waiting do not change the derived tables, so the test cannot tell they were used");

    // the scale written while the first holds the tables is used by the second alone
    fw.write_ok(R_LLR_LOCK, 0);
    wait_tables_taken("derivation held by the lock", taken);
    if (!taken) return;
    take = cycle;
    set_scale(12);
    if (cycle - take > 300 || fw.irq_seen[4] != irqs)
      tb_error($sformatf("CAL_SCALE written %0d cycles after the take, too late to be sure the first derivation still ran",
                         cycle - take));
    tables_if_derived(second);
    if (!tables_differ(first, second)) tb_error("scales 9 and 12 derive the same tables, the test cannot tell the derivations apart");

    // the second derivation follows the first by itself
    start = cycle;
    while (fw.irq_seen[4] == irqs && cycle - start < 20000) @(posedge env.vif.clk);
    if (fw.irq_seen[4] != irqs + 1) begin
      tb_error($sformatf("%0d CALIBRATION interrupts where the derivation held by the lock should have raised one",
                         fw.irq_seen[4] - irqs));
      return;
    end
    derivation_ends();
    if (cal.threshold_reached != reached + 1) tb_error("the model starts no derivation at the end of the one held by the lock");
    fw.read_ok(R_CAL_STATUS, status);
    if (status[0] != ks_cal_busy())
      tb_error($sformatf("CAL_STATUS %h, BUSY differs from the model once the derivation held by the lock has ended", status));
    else if (status[0]) sb.hit("cal derivation started after a waiting one");
    if (status[31:16] != ks_cal_frames_since())
      tb_error($sformatf("CAL_STATUS %h, frames since the derivation differ from the model's %0d once the next one has started",
                         status, ks_cal_frames_since()));

    // the first derivation's swap, read before the second swaps
    do fw.read_ok(R_LLR_STATUS, status); while (status[0] && cycle - start < 20000);
    expect_active(first, 5, "tables of the derivation held by the lock");
    expect_active(first, 6, "tables of the derivation held by the lock");
    fw.read_ok(R_CAL_STATUS, status);
    if (!status[0] || fw.irq_seen[4] != irqs + 1)
      tb_error("the second derivation ended before the tables of the first were read");

    finish_derivation(irqs + 1, "derivation started after the wait");
    repeat (2000) @(posedge env.vif.clk);
    if (fw.irq_seen[4] != irqs + 2)
      tb_error($sformatf("%0d CALIBRATION interrupts from the derivation held by the lock and the one after it",
                         fw.irq_seen[4] - irqs));
    check_counts("after the derivation started after the wait");

    // two frames below a threshold of 3 start nothing, but count towards the next derivation
    set_frame_threshold(3);
    start_waiting_derivation("derivation with frames below the threshold");
    irqs = fw.irq_seen[4];
    tables_if_derived(without);
    reached = cal.threshold_reached;
    count_while_waiting(class_job(5, 9000), irqs, "first frame below the threshold");
    count_while_waiting(class_job(6, 9000), irqs, "second frame below the threshold");
    if (cal.threshold_reached != reached) tb_error("the model reaches a threshold of 3 with two frames");
    tables_if_derived(first);
    if (!tables_differ(first, without))
      tb_error("the frames counted below the threshold do not change the derived tables, so the test cannot tell they were used");
    fw.write_ok(R_LLR_LOCK, 0);
    void'(ks_cal_derive_take());
    finish_derivation(irqs, "derivation with frames below the threshold");
    repeat (2000) @(posedge env.vif.clk);
    fw.read_ok(R_CAL_STATUS, status);
    if (status[0] || fw.irq_seen[4] != irqs + 1)
      tb_error($sformatf("CAL_STATUS %h and %0d CALIBRATION interrupts, a derivation followed frames below the threshold",
                         status, fw.irq_seen[4] - irqs));
    else sb.hit("cal no derivation after frames below the threshold");
    check_counts("after the derivation with frames below the threshold");

    irqs = fw.irq_seen[4];
    run_alone(class_job(7, 9000));
    if (cal.threshold_reached != reached + 1) tb_error("the model does not reach the threshold with the third frame");
    void'(ks_cal_derive_take());
    finish_derivation(irqs, "derivation started by the third frame");
    if (fw.irq_seen[4] > irqs) sb.hit("cal threshold reached with frames counted while waiting");
    check_counts("after the derivation started by the third frame");
    require({"cal count while a derivation waits", "cal threshold reached while a derivation waits",
             "cal derivation started after a waiting one", "cal no derivation after frames below the threshold",
             "cal threshold reached with frames counted while waiting", "cal interrupt"});
    env.check_counters();
  endtask

  // order-free cases: sweeps of one write around an event the ports cannot show

  task watch_packets();
    forever begin
      @(posedge env.vif.clk);
      for (int port = 0; port < env.vif.PORTS; port++)
        if (env.vif.s_tvalid[port] && env.vif.s_tready[port] && env.vif.s_tlast[port]) begin
          packets_ended++;
          packet_end = cycle;
        end
    end
  endtask

  // submit one job alone and return once both of its packets have ended
  task submit_until_packets(ks_job job, string when, output bit delivered);
    int ended_before = packets_ended;
    longint unsigned start = cycle;
    fw.submit_one(job);
    while (packets_ended < ended_before + 2 && cycle - start < 40000) @(posedge env.vif.clk);
    delivered = packets_ended >= ended_before + 2;
    if (!delivered) tb_error($sformatf("%s: %s delivered %0d packets", when, job.name(), packets_ended - ended_before));
  endtask

  task wait_until(longint unsigned when_cycle);
    while (cycle < when_cycle) @(posedge env.vif.clk);
  endtask

  // the write lands within a cycle or two of the wanted offset only if the register bus is free
  task write_at(longint unsigned when_cycle, bit [15:0] addr, bit [31:0] data, output longint unsigned done);
    wait_until(when_cycle);
    fw.write_ok(addr, data);
    done = cycle;
  endtask

  // CLEAR swept over the addition of a claimed frame's counts
  task clear_count_edge_test();
    int previous_delay = fw.csr_delay_max;
    int cleared_before = 0;
    int cleared_after = 0;
    int last_before = -1000;
    int first_after = 1 << 30;
    longint unsigned added;
    longint unsigned unseen = 0;
    longint unsigned issued;
    longint unsigned start;
    longint unsigned done;
    ks_job job;
    bit delivered;
    bit [31:0] frames;
    bring_up(1);
    fw.set_die_class(2, 1, 2);
    fw.set_die_class(6, 3, 29);
    set_enable(1);
    fw.csr_delay_max = 0;

    // when CAL_FRAMES moves after the packets of a fixed default-code frame end
    job = default_frame_job(1);
    submit_until_packets(job, "timed frame", delivered);
    if (!delivered) return;
    start = packet_end;
    do begin
      issued = cycle;
      fw.read_ok(R_CAL_FRAMES, frames);
      if (frames == 0) unseen = issued - start;
    end while (frames == 0 && cycle - start < 20000);
    added = cycle - start;
    env.wait_done();
    if (!job.calibrated || frames != 1) begin
      tb_error("the timed default-code frame was not counted");
      return;
    end
    check_counts("after the timed frame");
    $display("calibration: CAL_FRAMES of the timed frame read 0 from %0d and 1 at %0d cycles after its packets ended",
             unseen, added);

    // A CLEAR presented after the read of 1 was answered can only follow the timed frame's add,
    // so the sweep ends with the first such write. The add of a swept frame can come several
    // cycles before the timed frame's last read of 0, so the sweep starts 24 cycles before the
    // read of 1.
    for (int offset = int'(added) - 24; offset <= int'(added); offset++) begin
      int landed;
      string when = $sformatf("CLEAR %0d cycles after the packets ended", offset);

      // counts for CLEAR to remove, so a class written back over CLEAR shows
      if (ks_cal_frames() == 0) run_alone(class_job(20, 9000));
      job = default_frame_job(2 + (offset & 7));
      submit_until_packets(job, when, delivered);
      if (!delivered) return;
      start = packet_end;
      write_at(start + longint'(offset), R_CAL_CTRL, CAL_CLEAR | CAL_ENABLE, done);
      landed = int'(done - start);
      env.wait_done();
      if (!job.calibrated) tb_error($sformatf("%s: %s claimed and corrected, but not CALIBRATED", when, job.name()));

      // either outcome, and the counts, frames and flags that follow must be the model's for it
      void'(ks_cal_clear());
      fw.read_ok(R_CAL_FRAMES, frames);
      if (frames == 1) begin
        model_count(job);
        cleared_before++;
        if (landed > last_before) last_before = landed;
        sb.hit("cal clear before the frame's counts were added");
      end else if (frames == 0) begin
        cleared_after++;
        if (landed < first_after) first_after = landed;
        sb.hit("cal clear after the frame's counts were added");
      end else tb_error($sformatf("%s: CAL_FRAMES %0d after CLEAR and one frame", when, frames));
      $display("calibration: CLEAR acknowledged %0d cycles after the packets ended, CAL_FRAMES then %0d", landed, frames);
      check_counts(when);
    end
    fw.csr_delay_max = previous_delay;
    $display("calibration: CLEAR before the addition %0d times (last acknowledged %0d cycles after the packets ended), after it %0d times (first %0d)",
             cleared_before, last_before, cleared_after, first_after);
    require({"cal clear before the frame's counts were added", "cal clear after the frame's counts were added"});
    env.check_counters();
  endtask

  // tables that no class may mix: the derivation used the old or the new value of one register
  task check_one_of(int first[32][8], int second[32][8], string when, output int choice);
    bit [31:0] value;
    bit [31:0] word;
    int agree = 3;
    choice = -1;
    for (int c = 0; c < 32; c++)
      for (int copy = 1; copy >= 0; copy--) begin
        fw.write_ok(R_LLR_READ_SELECT, c | (copy << 8));
        for (int half = 0; half < 2; half++) begin
          fw.read_ok(half ? R_LLR_READ1 : R_LLR_READ0, value);
          for (int option = 0; option < 2; option++) begin
            word = 0;
            for (int e = 0; e < 4; e++) word[8*e+:7] = 7'(option ? second[c][4*half+e] : first[c][4*half+e]);
            if (value != word) agree &= ~(1 << option);
          end
        end
      end
    if (agree == 0) tb_error($sformatf("%s: the tables are neither those of the old value nor those of the new one", when));
    else if (agree == 3) tb_error($sformatf("%s: both values give the same tables, the test cannot tell them apart", when));
    else choice = agree == 2;
  endtask

  // A derivation waiting for firmware's lock takes the tables at the end of a load if firmware
  // swaps while the load of a fixed frame runs, so the take follows that load a fixed time after
  // the frame's packets end.
  task derive_after_load(ks_job job, int swap_after, string when, output bit delivered,
                         output longint unsigned swapped);
    longint unsigned done;
    start_waiting_derivation(when);
    submit_until_packets(job, when, delivered);
    if (!delivered) return;
    write_at(packet_end + swap_after, R_LLR_SWAP, 1, done);
    swapped = done - packet_end;
  endtask

  // CLEAR, CAL_SCALE and CAL_MIN_COUNT swept over the take of the tables
  task take_edge_test();
    int previous_delay = fw.csr_delay_max;
    int previous[32][8];
    int old_tables[32][8];
    int new_tables[32][8];
    int irqs;
    int choice;
    int outcomes[3][2];
    int tag = 10;
    int swap_after;
    longint unsigned took;
    longint unsigned unseen;
    longint unsigned issued;
    longint unsigned swapped;
    longint unsigned start;
    longint unsigned done;
    bit delivered;
    bit ended;
    bit [31:0] status;
    ks_job job;
    string names[3] = '{"CLEAR", "CAL_SCALE", "CAL_MIN_COUNT"};
    bring_up(1);
    fw.set_die_class(2, 1, 2);
    fw.set_die_class(6, 3, 29);
    set_min_count(2048);
    set_scale(9);
    set_enable(1);
    for (int i = 0; i < 2; i++) run_alone(class_job(i, 9000));
    set_enable(0);
    fw.csr_delay_max = 0;
    check_counts("before the derivations");

    // a swap that the frame's load holds back, and when the take then follows the frame's packets
    took = 0;
    for (int probe = 0; probe < 24 && took == 0; probe++) begin
      irqs = fw.irq_seen[4];
      derive_after_load(default_frame_job(2), 20 * probe, "timed take", delivered, swapped);
      if (!delivered) return;
      start = packet_end;
      unseen = 0;
      do begin
        issued = cycle;
        fw.read_ok(R_LLR_STATUS, status);
        if (!status[1]) unseen = issued - start;
      end while (!status[1] && cycle - start < 20000);
      if (cycle - start > swapped + 40) begin
        took = cycle - start;
        swap_after = 20 * probe;
      end
      void'(ks_cal_derive_take());
      finish_derivation(irqs, "timed take");
      env.wait_done();
    end
    if (took == 0) begin
      tb_error("no swap was held back by the load of the frame");
      return;
    end
    $display("calibration: with the swap %0d cycles after the packets of the frame ended, LLR_STATUS read no take from %0d and the take at %0d",
             swap_after, unseen, took);

    // a write presented after the read of the take was answered can only follow the timed take
    foreach (names[variant]) begin
      int offsets[$];
      for (int offset = int'(took) - 14; offset <= int'(took); offset++) offsets.push_back(offset);

      // the walk reads each class once, so CLEAR is also swept over the walk
      if (variant == 0) for (int offset = int'(took) + 8; offset < int'(took) + 500; offset += 24) offsets.push_back(offset);
      outcomes[variant] = '{0, 0};
      foreach (offsets[point]) begin
        int offset = offsets[point];
        int landed;
        string when = $sformatf("%s %0d cycles after the packets ended", names[variant], offset);

        // counts that derive both classes
        if (variant == 0 || ks_cal_total(2) < 2048) begin
          fw.set_llr_class(2, reset_table);
          fw.set_llr_class(29, reset_table);
          set_enable(1);
          for (int i = 0; i < 2; i++) run_alone(class_job(tag++ & 31, 9000));
          set_enable(0);
        end
        save_tables(previous);
        tables_if_derived(old_tables);
        case (variant)
          1: void'(ks_reg_set(KS_REG_CAL_SCALE, 14));
          2: void'(ks_reg_set(KS_REG_CAL_MIN_COUNT, 32'hFFFF_FFFF));
          default: ;
        endcase
        tables_if_derived(new_tables);

        irqs = fw.irq_seen[4];
        derive_after_load(default_frame_job(tag++ & 31), swap_after, when, delivered, swapped);
        if (!delivered) return;
        start = packet_end;
        case (variant)
          0: write_at(start + longint'(offset), R_CAL_CTRL, CAL_CLEAR, done);
          1: write_at(start + longint'(offset), R_CAL_SCALE, 14, done);
          default: write_at(start + longint'(offset), R_CAL_MIN_COUNT, 32'hFFFF_FFFF, done);
        endcase
        landed = int'(done - start);
        wait_derivation_end(irqs, when, ended);
        if (!ended) return;
        env.wait_done();

        // either outcome, and what follows must be the model's for it
        if (variant == 0) begin
          void'(ks_cal_clear());
          check_either_tables(previous, old_tables, when);
          check_counts(when);
          if (ks_cal_total(2) != 0 || ks_cal_total(29) != 0) tb_error($sformatf("%s: model counts left", when));
          save_tables(old_tables);
          outcomes[0][tables_differ(previous, old_tables)]++;
        end else begin
          check_one_of(old_tables, new_tables, when, choice);
          if (choice < 0) return;
          outcomes[variant][choice]++;
          if (choice) restore_tables(new_tables);
          else restore_tables(old_tables);
          sb.hit(choice ? $sformatf("cal %s written before the take", names[variant])
                        : $sformatf("cal %s written after the take", names[variant]));
          $display("calibration: %s acknowledged %0d cycles after the packets ended, taken %s the take", names[variant],
                   landed, choice ? "before" : "after");

          // the next derivation uses the new value whichever the first used
          fw.set_llr_class(2, reset_table);
          fw.set_llr_class(29, reset_table);
          derive_now($sformatf("derivation after %s", when));
          if (variant == 1) set_scale(9);
          else set_min_count(2048);
          fw.set_llr_class(2, reset_table);
          fw.set_llr_class(29, reset_table);
        end
      end
      if (variant == 0)
        $display("calibration: CLEAR swept over the take and the walk left the classes at their earlier tables %0d times and derived one or both %0d times",
                 outcomes[0][0], outcomes[0][1]);
      else
        $display("calibration: %s landed before the take %0d times and after it %0d times", names[variant],
                 outcomes[variant][1], outcomes[variant][0]);
    end
    fw.csr_delay_max = previous_delay;
    require({"cal CAL_SCALE written before the take", "cal CAL_SCALE written after the take",
             "cal CAL_MIN_COUNT written before the take", "cal CAL_MIN_COUNT written after the take",
             "cal class derived from counts before CLEAR", "cal class kept after CLEAR", "cal interrupt"});
    env.check_counters();
  endtask

  // a stream of frames through one derivation, so frames can finish while it holds the tables
  task held_frames_test();
    int batch_size = env.build.cores == 1 ? 10 : 32;
    int irqs;
    int most_held = 0;
    ks_job batch[$];
    bit [31:0] status;
    bit [31:0] frames;
    bit [31:0] at_take;
    bit taken;
    bit ended;
    longint unsigned start;
    bring_up();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
    set_scale(9);
    set_enable(1);
    for (int i = 0; i < 2; i++) run_alone(class_job(i, 9000));
    check_counts("before the derivations");

    // A load of the stream may come before or after the swap, and the model cannot tell which, so
    // no class passes and the tables stay as they are.
    set_min_count(32'hFFFF_FFFF);
    for (int round = 0; round < 3; round++) begin
      string when = $sformatf("derivation %0d over a stream of frames", round);
      batch.delete();
      for (int i = 0; i < batch_size; i++) batch.push_back(class_job(i, 9000));
      start_waiting_derivation(when);
      irqs = fw.irq_seen[4];
      fw.submit(batch);

      // give the lock back once some frames of the stream were counted
      start = cycle;
      while (cycle - start < 200000) begin
        int flagged = 0;
        foreach (batch[i]) flagged += batch[i].calibrated;
        if (flagged > round) break;
        @(posedge env.vif.clk);
      end
      fw.write_ok(R_LLR_LOCK, 0);
      wait_tables_taken(when, taken);
      if (!taken) return;
      fw.read_ok(R_CAL_FRAMES, at_take);

      // the model takes once it has every frame counted before the take
      start = cycle;
      while (ks_cal_frames() < at_take && cycle - start < 5000) @(posedge env.vif.clk);
      if (ks_cal_frames() != at_take) begin
        tb_error($sformatf("%s: CAL_FRAMES %0d at the take, model %0d", when, at_take, ks_cal_frames()));
        return;
      end
      void'(ks_cal_derive_take());

      // nothing is added while the tables are held
      do begin
        fw.read_ok(R_CAL_FRAMES, frames);
        fw.read_ok(R_LLR_STATUS, status);
        if (status[1] && frames != at_take)
          tb_error($sformatf("%s: CAL_FRAMES %0d while the tables are held, %0d at the take", when, frames, at_take));
      end while (status[1] && cycle - start < 5000);
      wait_derivation_end(irqs, when, ended);
      if (!ended) return;
      env.wait_done();
      check_tables(when);
      check_counts(when);
      if (cal.held_last > most_held) most_held = cal.held_last;
      $display("calibration: %s held %0d frames", when, cal.held_last);
      if (cal.held_last > 0) sb.hit("cal frame held by a derivation");
      if (cal.held_last > 1) sb.hit("cal frames held by one derivation");
    end
    $display("calibration: at most %0d frames held by one derivation", most_held);
    require({"cal frame held by a derivation", "cal interrupt"});
    env.check_counters();
  endtask
endclass
