class ks_tests_track extends ks_tests_cal;
  int next_tag;

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  function bit handles(string name);
    return name inside {"track_walk", "track_recipe", "track_relative", "track_write_meet", "track_disable",
                        "track_reset", "track_clear"};
  endfunction

  task run(string name);
    case (name)
      "track_walk": walk_test();
      "track_recipe": recipe_test();
      "track_relative": relative_test();
      "track_write_meet": write_meet_test();
      "track_disable": disable_test();
      "track_reset": reset_move_test();
      "track_clear": clear_move_test();
      default: tb_error($sformatf("unknown tracking test %s", name));
    endcase
  endtask

  // registers

  task check_track_reset_values(string when);
    fw.expect_reg(R_TRACK_CTRL, 0, {"TRACK_CTRL ", when});
    fw.expect_reg(R_TRACK_MIN_COUNT, 4096, {"TRACK_MIN_COUNT ", when});
    fw.expect_reg(R_TRACK_GAIN, 16, {"TRACK_GAIN ", when});
    fw.expect_reg(R_TRACK_DEAD_BAND, 2, {"TRACK_DEAD_BAND ", when});
    fw.expect_reg(R_TRACK_STEP_MAX, 16, {"TRACK_STEP_MAX ", when});
    fw.expect_reg(R_TRACK_LIMIT, 64, {"TRACK_LIMIT ", when});
    fw.expect_reg(R_TRACK_MOVES, 0, {"TRACK_MOVES ", when});
    fw.expect_reg(R_TRACK_SELECT, 0, {"TRACK_SELECT ", when});
    fw.expect_reg(R_TRACK_LOW, 0, {"TRACK_LOW ", when});
    fw.expect_reg(R_TRACK_HIGH, 0, {"TRACK_HIGH ", when});
    fw.expect_reg(R_TRACK_STATE, 0, {"TRACK_STATE ", when});
    for (int c = 0; c < 32; c++)
      fw.expect_reg(R_TRACK_OFFSET + 16'(4 * c), 0, $sformatf("TRACK_OFFSET%0d %s", c, when));
  endtask

  task set_track_enable(bit on);
    longint unsigned offered = cycle;
    fw.write_ok(R_TRACK_CTRL, on);
    sb.track.enable_written(on, offered);
    fw.expect_reg(R_TRACK_CTRL, on, "TRACK_CTRL read back");
    if (on) sb.hit("track enabled");
  endtask

  task set_track_min_count(int value);
    fw.write_ok(R_TRACK_MIN_COUNT, value);
    sb.track.min_count = value == 0 ? 1 : value;
    sb.track.params_written();
    fw.expect_reg(R_TRACK_MIN_COUNT, sb.track.min_count, "TRACK_MIN_COUNT read back");
  endtask

  // A write that may meet a move of its class. TRACK_MOVES then says whether the move changed T
  // before the write, and the model is served in the same order.
  task write_offset(int die_class, int value);
    bit [31:0] moves;
    longint unsigned offered = cycle;
    fw.write_ok(R_TRACK_OFFSET + 16'(4 * die_class), 32'(value) & 'hFF);
    serve_done(die_class);
    fw.read_ok(R_TRACK_MOVES, moves);
    if (sb.track.pending[die_class] && moves == ks_track_moves() + 1) begin
      sb.track.serve(die_class, offered);
      sb.hit("track move done before an offset write");
    end
    sb.track.offset_written(die_class, value, offered);
    fw.expect_reg(R_TRACK_OFFSET + 16'(4 * die_class), 32'(value) & 'hFF, "TRACK_OFFSET read back");
  endtask

  task read_state(int die_class, output bit [31:0] state);
    fw.write_ok(R_TRACK_SELECT, die_class);
    fw.read_ok(R_TRACK_STATE, state);
  endtask

  // every class but one whose move the registers show done
  task serve_done(int except = -1);
    bit [31:0] state;
    for (int c = 0; c < 32; c++)
      if (c != except && sb.track.pending[c]) begin
        read_state(c, state);
        if (!(state & TRACK_STATE_PENDING)) sb.track.serve(c, cycle);
      end
  endtask

  function bit any_pending();
    foreach (sb.track.pending[c]) if (sb.track.pending[c]) return 1;
    return 0;
  endfunction

  // T[c] may change only once the move's swap has taken effect, so the swap bit is read after it
  task wait_moves(string when, longint unsigned limit = 40000);
    longint unsigned start = cycle;
    bit [31:0] value;
    bit [31:0] status;
    while (any_pending() && cycle - start < limit) begin
      for (int c = 0; c < 32; c++)
        if (sb.track.pending[c]) begin
          fw.read_ok(R_TRACK_OFFSET + 16'(4 * c), value);
          fw.read_ok(R_LLR_STATUS, status);
          if (value[7:0] != 8'(sb.track.current_offset(c)) && status[0])
            tb_error($sformatf("%s: TRACK_OFFSET%0d is %h while the move's swap is still pending", when, c, value));
          read_state(c, value);
          if (!(value & TRACK_STATE_PENDING)) sb.track.serve(c, cycle);
        end
      yield_csr();
    end
    if (any_pending()) tb_error($sformatf("%s: a move is still pending after %0d cycles", when, limit));
  endtask

  task hold_tables();
    fw.write_ok(R_LLR_LOCK, 1);
    fw.expect_reg(R_LLR_LOCK, 1, "LLR_LOCK taken by firmware");
  endtask

  task release_tables();
    fw.write_ok(R_LLR_LOCK, 0);
  endtask

  // the move waits while firmware holds the tables, T and the tables stay as they are
  task check_held_move(int die_class, int cycles, string when);
    bit [31:0] value;
    longint unsigned start = cycle;
    if (!sb.track.pending[die_class]) begin
      tb_error($sformatf("%s: the model decided no move of class %0d", when, die_class));
      return;
    end
    while (cycle - start < cycles) begin
      read_state(die_class, value);
      if (!(value & TRACK_STATE_PENDING))
        tb_error($sformatf("%s: class %0d not pending while firmware holds the tables (TRACK_STATE %h)", when,
                           die_class, value));
      fw.read_ok(R_TRACK_OFFSET + 16'(4 * die_class), value);
      if (value[7:0] != 8'(sb.track.current_offset(die_class)))
        tb_error($sformatf("%s: TRACK_OFFSET%0d changed to %h while firmware holds the tables", when, die_class,
                           value));
      yield_csr();
    end
    sb.hit("track move held by the firmware lock");
  endtask

  // The class's entries are the reset table where a move or a cancelled move after its write has
  // restored them, or else the earlier table. The model follows the one read.
  task follow_restore(int die_class, int earlier[8], string when);
    bit [31:0] value[2];
    bit [31:0] reset_word[2];
    bit [31:0] earlier_word[2];
    bit model_reset = 1;
    for (int e = 0; e < 8; e++) if (ks_llr_table_get(die_class, e) != reset_table[e]) model_reset = 0;
    wait_llr_idle(when);
    fw.write_ok(R_LLR_READ_SELECT, die_class);
    fw.read_ok(R_LLR_READ0, value[0]);
    fw.read_ok(R_LLR_READ1, value[1]);
    for (int half = 0; half < 2; half++) begin
      reset_word[half] = 0;
      earlier_word[half] = 0;
      for (int e = 0; e < 4; e++) begin
        reset_word[half][8*e+:7] = 7'(reset_table[4*half+e]);
        earlier_word[half][8*e+:7] = 7'(earlier[4*half+e]);
      end
    end
    if (value == reset_word) begin
      void'(ks_llr_table_default(die_class));
      if (!model_reset && reset_word != earlier_word) sb.hit("track entries restored by a cancelled move");
    end else if (value == earlier_word) begin
      if (model_reset)
        tb_error($sformatf("%s: class %0d keeps its earlier entries after a move that changed T", when, die_class));
      for (int e = 0; e < 8; e++) void'(ks_llr_table_set(die_class, e, earlier[e]));
    end else begin
      tb_error($sformatf("%s: class %0d entries %h %h are neither the reset table nor the earlier one", when,
                         die_class, value[1], value[0]));
    end
  endtask

  // jobs

  function ks_job track_job(int snr_mdb);
    ks_job job = class_job(next_tag, snr_mdb);
    next_tag = (next_tag + 1) % env.build.tags;
    return job;
  endfunction

  // replica A on a class 3 die, replica B on a die of class 5, whose sense fails so that it does not count
  function ks_job two_class_job(int snr_mdb);
    ks_job job = track_job(snr_mdb);
    job.channel = '{2, 4};
    job.die = '{1, 2};
    job.plan[0][1] = PLAN_SENSE_FAIL;
    return job;
  endfunction

  task classes();
    fw.set_die_class(2, 1, 3);
    fw.set_die_class(6, 3, 3);
    fw.set_die_class(4, 2, 5);
    fw.set_die_class(9, 5, 5);
    fw.set_die_class(11, 0, 7);
    fw.set_die_class(13, 6, 7);
  endtask

  task track_bring_up();
    bring_up();
    check_track_reset_values("after reset");
    next_tag = 0;
    classes();
  endtask

  // Pass 0 of the seed at zero offsets, as the model decodes it with weight 1 on both replicas,
  // so a test can keep the frames that pass 0 does not correct.
  function bit pass0_corrects(ks_job job);
    int frame = ks_frame_new_data(sb.code_slot[job.code_id], job.seed);
    bit ok;
    for (int r = 0; r < 2; r++)
      void'(ks_frame_read(frame, r, job.channel_kind, job.snr_mdb, 0, job.seed + 104729 * r));
    void'(ks_frame_merge(frame, 3, 3, 3, 3));
    void'(ks_decode(sb.code_slot[job.code_id], frame, 20));
    ok = ks_dec_crc_ok(frame) == 1;
    void'(ks_frame_free(frame));
    return ok;
  endfunction

  // tests

  // T[3] walks from 0 on the TLC channel, pass 0 alone
  task walk_test();
    string path = "0";
    int changes = 0;
    bit held = 0;
    track_bring_up();
    fw.set_llr_class(3, poor_table);
    set_track_min_count(256);
    set_enable(1);
    set_track_enable(1);

    for (int i = 0; i < 40; i++) begin
      ks_job job = track_job(5500);
      int start_offset = sb.track.current_offset(3);
      if (changes == 0 && !held) begin
        hold_tables();
        held = 1;
      end
      run_alone(job);
      if (!sb.track.pending[3]) begin
        check_track($sformatf("after frame %0d", i));
        continue;
      end

      if (held) begin
        check_held_move(3, 400, "first move");
        release_tables();
        held = 0;
      end
      wait_moves($sformatf("move after frame %0d", i));
      if (sb.track.current_offset(3) != start_offset) begin
        changes++;
        path = $sformatf("%s, %0d after %0d counted frames", path, sb.track.current_offset(3), cal.flagged);
        check_tables($sformatf("entries after the move to %0d", sb.track.current_offset(3)));
      end
      check_counts($sformatf("after the move of frame %0d", i));
    end
    if (held) release_tables();
    set_enable(0);
    check_counts("after the walk");

    $display("tracking: class 3 at %s, %0d moves in %0d counted frames", path, ks_track_moves(), cal.flagged);
    if (changes < 2) tb_error($sformatf("class 3 changed T %0d times on the TLC channel", changes));
    if (sb.track.current_offset(3) >= 0) tb_error($sformatf("T[3] ends at %0d, the drift is downward",
                                                            sb.track.current_offset(3)));
    require({"track move", "track move decided", "track sense of pass 0 at T", "track state read back",
             "track move held by the firmware lock"});
    env.check_counters();
  endtask

  // pass 0 fails at T = 0, a level pass at -30 corrects and its counts move T[3]
  task recipe_test();
    int counted_late = 0;
    int start_offset;
    track_bring_up();
    fw.program_recipe(1, 1, 24'hE2_E2_E2);
    fw.set_recipe_valid(3);
    set_track_min_count(200);
    set_enable(1);
    set_track_enable(1);

    for (int i = 0; i < 40 && !sb.track.pending[3]; i++) begin
      ks_job job = track_job(2500);
      job.recipe = 1;
      job.passes = 2;
      if (pass0_corrects(job)) begin
        sb.hit("track frame skipped, pass 0 corrects it");
        continue;
      end
      run_alone(job);
      if (job.calibrated && ks_job_field(job.model, KS_JF_PASSES) == 2) begin
        counted_late++;
        sb.hit("track count from a recipe pass");
      end
      if (!sb.track.pending[3]) check_track($sformatf("after frame %0d", i));
    end
    if (!sb.track.pending[3]) begin
      tb_error($sformatf("no move of class 3 after %0d frames counted from pass 1", counted_late));
      return;
    end

    if (ks_track_anchor(3) != -30)
      tb_error($sformatf("the move gathers at %0d, pass 1 reads at -30", ks_track_anchor(3)));
    start_offset = sb.track.current_offset(3);
    wait_moves("move from the recipe pass");
    check_counts("after the move");
    $display("tracking: %0d frames counted from pass 1, T[3] moves from %0d to %0d", counted_late, start_offset,
             sb.track.current_offset(3));
    if (sb.track.current_offset(3) - (-30) > sb.track.step_max || -30 - sb.track.current_offset(3) > sb.track.step_max)
      tb_error($sformatf("T[3] moved to %0d, more than TRACK_STEP_MAX from the working offset", sb.track.current_offset(3)));

    // pass 0 now reads near the working offset
    for (int i = 0; i < 4; i++) begin
      ks_job job = track_job(2500);
      job.recipe = 1;
      job.passes = 2;
      run_alone(job);
      wait_moves($sformatf("after job %0d at the moved offset", i));
    end
    set_enable(0);
    check_counts("after pass 0 at the moved offset");
    require({"track move", "track count from a recipe pass", "track sense of pass 0 at T"});
    env.check_counters();
  endtask

  // absolute and relative entries on classes far from T = 0
  task relative_test();
    ks_job jobs[$];
    bit [31:0] value;
    track_bring_up();
    fw.program_recipe(2, 1, 24'h0A_0A_0A, 1);
    fw.program_recipe(2, 2, 24'h9C_9C_9C, 1);
    fw.program_recipe(2, 3, 24'hEC_D8_C4, 0);
    fw.program_recipe(2, 4, 24'hEC_64_7F, 1);
    fw.program_recipe(2, 5, 24'h00_00_00, 0);
    fw.set_recipe_valid(5);
    fw.write_ok(R_RECIPE_SELECT, 2 | (4 << 4));
    fw.expect_reg(R_RECIPE_DATA, RECIPE_RELATIVE | 24'hEC_64_7F, "RECIPE_DATA with RELATIVE read back");
    fw.write_ok(R_RECIPE_SELECT, 2 | (7 << 4));
    fw.expect_reg(R_RECIPE_DATA, 0, "unwritten RECIPE_DATA");

    // T preloaded while disabled
    write_offset(3, -60);
    write_offset(7, 100);
    set_track_enable(1);

    for (int round = 0; round < 2; round++) begin
      foreach (jobs[i]) jobs.delete(i);
      for (int k = 0; k < 3; k++) begin
        ks_job job = track_job(9000);
        job.channel_kind = KS_CH_AWGN;
        case (k)
          0: begin job.channel = '{2, 6}; job.die = '{1, 3}; end
          1: begin job.channel = '{11, 13}; job.die = '{0, 6}; end
          default: begin job.channel = '{4, 9}; job.die = '{2, 5}; end
        endcase
        job.recipe = 2;
        job.passes = 6;
        for (int p = 0; p < 5; p++) job.plan[p] = '{PLAN_SENSE_FAIL, PLAN_SENSE_FAIL};
        jobs.push_back(job);
      end
      fw.submit(jobs);
      env.wait_done();
      foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
      // a second round with the class of the first pair moved by firmware
      if (round == 0) write_offset(3, -128);
    end

    fw.read_ok(R_TRACK_OFFSET + 16'(4 * 3), value);
    if (value[7:0] != 8'h80) tb_error($sformatf("TRACK_OFFSET3 %h after writing -128", value));
    check_track("after the relative entries");
    $display("tracking: %0d senses checked, %0d with one possible value", sb.track.checked, sb.track.checked_exact);
    require({"track sense of pass 0 at T", "track sense of a relative entry with T nonzero", "track sense saturated",
             "track sense of an absolute entry with T nonzero"});
    env.check_counters();
  endtask

  task expect_status(ks_job job, int status);
    if (!job.completed) tb_error($sformatf("%s: not completed", job.name()));
    else if (ks_job_field(job.model, KS_JF_STATUS) != status)
      tb_error($sformatf("%s: the model gives status %0d, the test was built for %0d", job.name(),
                         ks_job_field(job.model, KS_JF_STATUS), status));
  endtask

  // firmware writes of T meeting moves of their own class and of another
  task write_meet_test();
    int release_to_move = -1;
    track_bring_up();
    set_track_min_count(1);
    set_enable(1);
    set_track_enable(1);

    // a write of T[3] cancels the move of class 3 before it writes entries
    fw.set_llr_class(3, poor_table);
    hold_tables();
    run_alone(track_job(5500));
    check_held_move(3, 200, "move held for a write of its class");
    write_offset(3, -12);
    check_track("after the write cancelled the move");
    release_tables();
    repeat (200) @(posedge env.vif.clk);
    check_tables("a cancelled move before its write");

    // a write of T[5] while the move of class 3 waits, both reach the sequencer
    hold_tables();
    run_alone(two_class_job(9000));
    check_held_move(3, 200, "move held for a write of another class");
    write_offset(5, 20);
    check_track("after a write of another class");
    release_tables();
    wait_moves("move after the write of another class");
    check_tables("after the move");
    run_alone(two_class_job(9000));
    wait_moves("move of the checking job");

    // The write of T[5] is swept over the cycle in which the move's change leaves, and a write of
    // T[3] over every phase of its own move. The first round measures the move, and the first job of
    // each round reads both mirrors as the round before left them.
    for (int delay = 0; delay < 17; delay++) begin
      longint unsigned released;
      bit [31:0] moves;
      run_alone(two_class_job(9000));
      wait_moves($sformatf("checking job of round %0d", delay));
      follow_restore(3, poor_table, $sformatf("checking job of round %0d", delay));

      write_offset(3, 0);
      fw.set_llr_class(3, poor_table);
      hold_tables();
      run_alone(two_class_job(9000));
      release_tables();
      if (!sb.track.pending[3]) continue;
      released = cycle;
      if (release_to_move < 0) begin
        do fw.read_ok(R_TRACK_MOVES, moves); while (moves == ks_track_moves() && cycle - released < 4000);
        release_to_move = cycle - released;
        $display("tracking: the move changes T about %0d cycles after the tables are given back", release_to_move);
        serve_done();
        follow_restore(3, poor_table, "measured move");
        continue;
      end
      while (cycle + 12 < released + longint'(release_to_move) + delay) @(posedge env.vif.clk);
      if (delay % 2) begin
        write_offset(3, -8 - delay);
        follow_restore(3, poor_table, $sformatf("write of T[3] at delay %0d", delay));
      end else begin
        write_offset(5, 20 + delay);
        wait_moves($sformatf("move beside the write of T[5] at delay %0d", delay));
        follow_restore(3, poor_table, $sformatf("move at delay %0d", delay));
      end
      wait_moves($sformatf("round %0d", delay));
      check_track($sformatf("after the writes at delay %0d", delay));
    end

    // the senses of the last round check both classes' mirrors
    run_alone(two_class_job(9000));
    wait_moves("last job");
    set_enable(0);
    check_counts("after the sweep");
    require({"track move", "track move cancelled by an offset write", "track move held by the firmware lock",
             "track move done before an offset write", "track sense of pass 0 at T"});
    env.check_counters();
  endtask

  // disabling with T nonzero, then enabling again
  task disable_test();
    ks_job job;
    bit [31:0] state;
    int low;
    int high;
    track_bring_up();
    fw.program_recipe(1, 1, 24'hF6_F6_F6, 1);
    fw.set_recipe_valid(3);
    set_track_min_count(1);

    // preloaded while disabled, pass 0 still at zero
    write_offset(3, -40);
    job = track_job(9000);
    job.recipe = 1;
    job.passes = 2;
    job.plan[0] = '{PLAN_SENSE_FAIL, PLAN_SENSE_FAIL};
    run_alone(job);

    set_track_enable(1);
    job = track_job(9000);
    job.recipe = 1;
    job.passes = 2;
    job.plan[0] = '{PLAN_SENSE_FAIL, PLAN_SENSE_FAIL};
    run_alone(job);

    // disabled with a move pending: the move is cancelled, T, L, H and A stay
    set_enable(1);
    hold_tables();
    run_alone(track_job(5500));
    check_held_move(3, 200, "move held before disabling");
    read_state(3, state);
    low = ks_track_low(3);
    high = ks_track_high(3);
    set_track_enable(0);
    release_tables();
    repeat (200) @(posedge env.vif.clk);
    check_track("after disabling with a move pending");
    if (ks_track_low(3) != low || ks_track_high(3) != high || ks_track_offset(3) != -40)
      tb_error("the model changed L, H or T of class 3 on disabling");

    // release 1.0 offsets, the RELATIVE bit ignored
    for (int i = 0; i < 2; i++) begin
      job = track_job(9000);
      job.recipe = 1;
      job.passes = 2;
      job.plan[0] = '{PLAN_SENSE_FAIL, PLAN_SENSE_FAIL};
      run_alone(job);
    end
    check_counts("counted while disabled");

    // enabled again, T[3] back on the senses
    set_track_enable(1);
    job = track_job(9000);
    job.recipe = 1;
    job.passes = 2;
    job.plan[0] = '{PLAN_SENSE_FAIL, PLAN_SENSE_FAIL};
    run_alone(job);
    wait_moves("after enabling again");
    set_enable(0);
    check_counts("after enabling again");
    require({"track sense while disabled with T nonzero", "track sense of pass 0 at T",
             "track sense of a relative entry with T nonzero", "track move cancelled by disabling"});
    env.check_counters();
  endtask

  // reset with a move pending, then an access in the first cycle after it
  task reset_move_test();
    bit [31:0] value;
    track_bring_up();
    set_track_min_count(1);
    set_enable(1);
    set_track_enable(1);
    write_offset(7, 33);
    hold_tables();
    run_alone(track_job(5500));
    check_held_move(3, 200, "move held before reset");

    env.reset(10);
    fw.read_ok(R_TRACK_OFFSET + 16'(4 * 7), value);
    if (value != 0) tb_error($sformatf("TRACK_OFFSET7 %h in the first access after reset", value));
    check_track_reset_values("after reset with a move pending");
    sb.hit("track reset with a move pending");

    // the block works on at release 1.0's offsets, and the counters start again
    cal.enabled = 0;
    sb.accepted = 0;
    sb.rejected = 0;
    sb.completions = 0;
    track_bring_up();
    run_alone(track_job(9000));
    check_track("after reset");
    require({"track reset with a move pending", "track move held by the firmware lock"});
    env.check_counters();
  endtask

  // CLEAR with a move pending
  task clear_move_test();
    track_bring_up();
    set_track_min_count(1);
    set_enable(1);
    set_track_enable(1);
    write_offset(5, -16);
    fw.set_llr_class(3, poor_table);
    hold_tables();
    run_alone(two_class_job(9000));
    check_held_move(3, 200, "move held before CLEAR");
    fw.write_ok(R_CAL_CTRL, CAL_CLEAR | CAL_ENABLE);
    void'(ks_cal_clear());
    sb.track.cleared();
    check_track("after CLEAR with a move pending");
    release_tables();
    repeat (200) @(posedge env.vif.clk);
    check_tables("CLEAR before the move wrote entries");
    run_alone(two_class_job(9000));
    wait_moves("after CLEAR");
    set_enable(0);
    check_counts("after CLEAR");
    require({"track move cancelled by CLEAR", "track move held by the firmware lock", "track sense of pass 0 at T"});
    env.check_counters();
  endtask
endclass
