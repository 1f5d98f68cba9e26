class ks_tests;
  ks_env env;
  ks_firmware fw;
  ks_flash_backend flash;
  ks_host_memory mem;
  ks_scoreboard sb;
  ks_tests_cal cal_tests;
  ks_tests_order order_tests;
  ks_tests_track track_tests;

  function new(ks_env env_value);
    env = env_value;
    fw = env.fw;
    flash = env.flash;
    mem = env.mem;
    sb = env.sb;
    cal_tests = new(env_value);
    order_tests = new(env_value);
    track_tests = new(env_value);
  endfunction

  task run(string name);
    env.start();
    case (name)
      "single": single();
      "many": many(40, 1);
      "random_init", "random_init_seed5": many(8, 0);
      "crc_fail": crc_fail();
      "reject": reject();
      "cq_full": cq_full();
      "die_contention": die_contention();
      "dup_short": dup_short();
      "twin_ports": twin_ports();
      "timeout": timeout();
      "late_response": late_response();
      "flash_errors": flash_errors();
      "erased": erased();
      "misdirected": misdirected();
      "host_errors": host_errors();
      "reset": reset_traffic();
      "stall_resume": stall_resume();
      "code_swap": code_swap();
      "large_smoke": large_smoke();
      default: begin
        bit found;
        if (cal_tests.handles(name)) begin
          cal_tests.run(name);
        end else if (order_tests.handles(name)) begin
          order_tests.run(name);
        end else if (track_tests.handles(name)) begin
          track_tests.run(name);
        end else begin
          run_more(name, found);
          if (!found) tb_error($sformatf("unknown test %s", name));
        end
      end
    endcase
    env.finish();
  endtask

  virtual task run_more(string name, output bit found);
    found = 0;
  endtask

  function int free_tag();
    int tag;
    do tag = env.rng.below(env.build.tags); while (sb.active.exists(tag));
    return tag;
  endfunction

  task require(string names[$]);
    foreach (names[i]) if (sb.hits(names[i]) == 0) tb_error($sformatf("cover point not reached: %s", names[i]));
  endtask

  task expect_counter(bit [15:0] addr, int expected, string what);
    fw.expect_reg(addr, expected, what);
  endtask

  task expect_status(ks_job job, int status);
    if (!job.completed) tb_error($sformatf("%s: not completed", job.name()));
    else if (job.model < 0) tb_error($sformatf("%s: completed without a model job", job.name()));
    else if (ks_job_field(job.model, KS_JF_STATUS) != status)
      tb_error($sformatf("%s: the model gives status %0d, the test was built for %0d", job.name(),
                         ks_job_field(job.model, KS_JF_STATUS), status));
  endtask

  // tag 17 example on the default code
  task single();
    ks_job job;
    env.bring_up(1, 0);
    fw.set_recipe_valid('h5);
    fw.program_recipe(2, 1, 24'hF8_F0_00);
    fw.program_recipe(2, 2, 24'h08_00_10);
    fw.program_recipe(2, 3, 24'hF0_E8_F8);
    job = env.new_job(17, 0);
    job.channel = '{3, 9};
    job.die = '{1, 0};
    job.block = '{812, 77};
    job.page = '{40, 40};
    job.recipe = 2;
    job.passes = 4;
    job.iterations = 20;
    job.snr_mdb = 7000;
    fw.submit_one(job);
    env.wait_done();
    expect_status(job, ST_CORRECTED);
    require({"status 0", "data burst"});
    env.check_counters();
  endtask

  // random traffic with backpressure everywhere and tags reused
  task many(int total, bit busy);
    int submitted = 0;
    int entries[8] = '{48, -8, 8, -20, 20, -20, 8, -48};
    env.bring_up(0, 1);
    if (busy) begin
      mem.set_busy();
      flash.set_busy();
      fw.csr_delay_max = 4;
      fw.set_llr_class(3, entries);
      fw.set_die_class(2, 1, 3);
      fw.set_die_class(5, 0, 3);
      fw.set_die_class(11, 7, 3);
      fw.set_recipe_valid('h3);
      for (int p = 1; p < 8; p++) fw.program_recipe(1, p, {8'(4 * p), 8'(2 * p), 8'(-2 * p)});
      fw.set_register(R_ITER_MAX, 12);
      fw.set_register(R_ITER_DEFAULT, 5);
    end
    while (submitted < total) begin
      ks_job batch[$];
      int count = env.rng.range(1, 4);
      for (int i = 0; i < count && submitted < total; i++) begin
        ks_job job;
        if (sb.active.num() + batch.size() >= env.build.tags - 1) break;
        job = env.new_job(free_tag(), 1);
        foreach (batch[b]) if (batch[b].tag == job.tag) job.tag = -1;
        if (job.tag < 0) continue;
        job.passes = env.rng.range(1, 3);
        job.recipe = busy ? env.rng.range(0, 1) : 0;
        job.iterations = env.rng.chance(30) ? 0 : env.rng.range(2, 20);
        job.channel_kind = env.rng.chance(30) ? KS_CH_TLC : KS_CH_AWGN;
        job.snr_mdb = env.rng.range(4000, 9000);
        if (busy && env.rng.chance(20)) begin
          job.channel[0] = 2;
          job.die[0] = 1;
          if (job.channel[1] == 2) job.channel[1] = 3;
        end
        batch.push_back(job);
        submitted++;
      end
      if (batch.size() > 0) fw.submit(batch);
      repeat (env.rng.range(0, busy ? 600 / env.build.cores : 100)) @(posedge env.vif.clk);
      while (sb.active.num() >= env.build.tags - 4) @(posedge env.vif.clk);
    end
    env.wait_done();
    if (busy) require({"data burst cut at 4 KiB", "completion ring wrap", "flash credits exhausted", "die shared by jobs in flight"});
    require({"status 0"});
    env.check_counters();
  endtask

  // a codeword that decodes cleanly but carries a wrong CRC
  task crc_fail();
    ks_job bad;
    ks_job good;
    int bytes;
    env.bring_up(0, 1);
    bad = env.new_job(3, 1);
    bytes = ks_code_param(sb.code_slot[1], KS_P_DATA_BYTES);
    bad.frame = ks_frame_new_data(sb.code_slot[1], bad.seed);
    void'(ks_frame_set_data_byte(bad.frame, bytes - 1, ks_frame_data_byte(bad.frame, bytes - 1) ^ 'h5A));
    void'(ks_frame_encode(bad.frame));
    bad.passes = 2;
    bad.snr_mdb = 9000;
    good = env.new_job(4, 1);
    fw.submit_one(bad);
    fw.submit_one(good);
    env.wait_done();
    expect_status(bad, ST_UNCORRECTABLE);
    expect_status(good, ST_CORRECTED);
    if (!(ks_job_field(bad.model, KS_JF_FLAGS) & FL_CRC_FAIL)) tb_error("model did not flag the CRC failure");
    expect_counter(R_MISCORRECTIONS, 2, "MISCORRECTIONS");
    require({"crc failure flagged", "status 3", "sense of a later pass"});
    env.check_counters();
  endtask

  // every reject cause, the first failing check winning
  task reject();
    ks_job jobs[$];
    ks_job busy;
    ks_job job;
    env.bring_up(0, 1);
    busy = env.new_job(5, 1);
    flash.die_sense_delay[busy.channel[0] * 8 + busy.die[0]] = 3000;
    jobs.push_back(busy);

    job = env.new_job(env.build.tags, 1);
    jobs.push_back(job);
    job = env.new_job('hFFFF, 1);
    jobs.push_back(job);
    job = env.new_job(5, 1);
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.code_id = 4;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.code_id = 2;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.passes = 0;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.passes = 9;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.recipe = 16;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.recipe = 3;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.channel[1] = 16;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.die[0] = 8;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.channel[1] = job.channel[0];
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.dest += 8;
    jobs.push_back(job);
    job = env.new_job(env.build.tags + 8, 1);
    job.code_id = 7;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.passes = 0;
    job.channel[0] = 20;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    job.recipe = 3;
    job.channel[1] = job.channel[0];
    job.dest += 1;
    jobs.push_back(job);
    job = env.new_job(8, 1);
    jobs.push_back(job);
    fw.submit(jobs);
    env.wait_done();
    foreach (jobs[i]) begin
      if (i == 0 || i == jobs.size() - 1) expect_status(jobs[i], ST_CORRECTED);
      else if (jobs[i].accept) tb_error($sformatf("reject test: descriptor %0d was expected to be refused", i));
    end
    for (int cause = 1; cause <= 8; cause++)
      if (sb.hits($sformatf("reject cause %0d", cause)) == 0) tb_error($sformatf("reject cause %0d not exercised", cause));
    require({"status 4"});
    env.check_counters();
  endtask

  // firmware leaves the completion ring full for a while
  task cq_full();
    ks_job jobs[$];
    bit [31:0] tail;
    longint unsigned start;
    env.reset(10);
    fw.check_reset_values();
    fw.model_defaults();
    void'(ks_code_make_test(2, KS_TEST_SMALL, 1));
    fw.load_code(1, 2);
    fw.setup_rings(env.sq_base, 4, env.cq_base, 2);
    fw.cq_hold = 1;
    fork
      fw.reaper();
    join_none

    // more jobs than the ring and every slot can hold
    for (int i = 0; i < fw.cq_size + env.build.slots + 1; i++) jobs.push_back(env.new_job(i + 1, 1));
    fw.submit(jobs);
    start = cycle;
    while (sb.completions < fw.cq_size - 1 && cycle - start < 100000) @(posedge env.vif.clk);
    repeat (4000) @(posedge env.vif.clk);
    if (sb.completions != fw.cq_size - 1)
      tb_error($sformatf("%0d completions written into a ring of %0d", sb.completions, fw.cq_size));
    fw.read_ok(R_CQ_TAIL, tail);
    if (tail != fw.cq_size - 1) tb_error($sformatf("CQ_TAIL %0d with the ring full", tail));
    sb.hit("completion ring full");
    for (int round = 0; round < 6; round++) begin
      fw.cq_hold = round % 2;
      if (!fw.cq_hold) fw.advance_head();
      repeat (1500) @(posedge env.vif.clk);
    end
    fw.cq_hold = 0;
    fw.advance_head();
    env.wait_done();
    if (sb.hits("completion ring wrap") < 2) tb_error("completion ring wrapped fewer than twice");
    require({"completion ring full", "completion ring wrap"});
    env.check_counters();
  endtask

  // jobs contend for dies while a die holds another job's page
  task die_contention();
    ks_job jobs[$];
    env.bring_up(0, 1);
    flash.die_sense_delay[2 * 8 + 3] = 700;
    flash.die_sense_delay[6 * 8 + 1] = 150;
    // two more jobs than slots wait on one die for replica A
    for (int i = 0; i < env.build.slots + 6; i++) begin
      ks_job job = env.new_job(i + 10, 1);
      if (i < env.build.slots + 2) begin
        job.channel = '{2, 10 + i % 5};
        job.die = '{3, i % 8};
      end else begin
        job.channel = '{6, 2};
        job.die = '{1, 3};
      end
      jobs.push_back(job);
    end
    flash.ready_percent = 70;
    fw.submit(jobs);
    env.wait_done();
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    require({"die shared by jobs in flight"});
    env.check_counters();
  endtask

  // duplicated, short, long and stalled packets
  task dup_short();
    ks_job jobs[$];
    ks_job job;
    env.bring_up(0, 1);
    job = env.new_job(1, 1);
    job.plan[0][1] = PLAN_DUPLICATE;
    jobs.push_back(job);
    job = env.new_job(2, 1);
    job.plan[0][0] = PLAN_SHORT;
    jobs.push_back(job);
    job = env.new_job(3, 1);
    job.plan[0][1] = PLAN_LONG;
    jobs.push_back(job);
    job = env.new_job(4, 1);
    job.plan[0][0] = PLAN_STALL;
    jobs.push_back(job);
    job = env.new_job(5, 1);
    job.plan[0][0] = PLAN_DUPLICATE;
    job.plan[0][1] = PLAN_SHORT;
    jobs.push_back(job);
    job = env.new_job(6, 1);
    job.plan[0][0] = PLAN_SHORT;
    job.plan[0][1] = PLAN_LONG;
    job.passes = 2;
    jobs.push_back(job);
    fw.set_register(R_TIMEOUT, 4000);
    fw.submit(jobs);
    env.wait_done();
    expect_status(jobs[0], ST_CORRECTED);
    expect_status(jobs[1], ST_CORRECTED_SINGLE);
    expect_status(jobs[2], ST_CORRECTED_SINGLE);
    expect_status(jobs[3], ST_CORRECTED);
    expect_status(jobs[4], ST_CORRECTED_SINGLE);
    expect_status(jobs[5], ST_CORRECTED);
    require({"duplicated transfer", "replica outcome OUT_SHORT", "replica outcome OUT_LONG", "stalled packet resumed", "status 1"});
    env.check_counters();
  endtask

  // One transfer starts on every port, the received packet on each port in turn. The copies above
  // it start in the same cycle and those below one cycle later, and all carry random beats, so a
  // port that wrongly receives a copy gives a syndrome weight and zero count other than the model's.
  task twin_ports();
    env.bring_up(0, 1);
    for (int i = 0; i < 2 * env.build.ports; i++) begin
      ks_job job = env.new_job(i + 1, 1);
      int replica = i % 2;
      job.twin_port[replica] = i / 2;
      job.plan[0][replica] = PLAN_TWIN_PORTS;
      fw.submit_one(job);
      env.wait_done();
      expect_status(job, ST_CORRECTED);
    end

    // each copy must have started where the group put it
    foreach (flash.twins[i]) begin
      ks_packet packet = flash.twins[i];
      ks_packet lead = null;
      foreach (flash.twins[k])
        if (flash.twins[k].twin_group == packet.twin_group && flash.twins[k].settle) lead = flash.twins[k];
      if (lead == null) begin
        tb_error($sformatf("%s replica %0d: no received packet among the copies", packet.job.name(), packet.replica));
        continue;
      end
      if (packet == lead) continue;
      if (packet.start_cycle != lead.start_cycle + packet.twin_late)
        tb_error($sformatf("%s replica %0d: copy on port %0d started %0d cycles after the packet on port %0d, planned %0d",
                           packet.job.name(), packet.replica, packet.port,
                           longint'(packet.start_cycle) - longint'(lead.start_cycle), lead.port, packet.twin_late));
      else if (packet.twin_late) sb.hit("transfer started on a lower port one cycle later");
      else sb.hit("transfer started on a higher port in the same cycle");
    end
    require({"transfer started on a higher port in the same cycle", "transfer started on a lower port one cycle later"});
    env.check_counters();
  endtask

  // replica B never answers, then its die stays blocked until released
  task timeout();
    ks_job first;
    ks_job blocked;
    ks_job after;
    ks_job lost;
    longint unsigned sense_b;
    int blocked_die;
    env.bring_up(0, 1);
    fw.set_register(R_TIMEOUT, 2000);
    first = env.new_job(1, 1);
    first.plan[0][1] = PLAN_NO_SENSE_RESPONSE;
    blocked_die = first.channel[1] * 8 + first.die[1];
    fw.submit_one(first);
    env.wait_done();
    expect_status(first, ST_CORRECTED_SINGLE);
    sense_b = first.sense_cycle[1];
    if (first.complete_cycle < sense_b + 2000)
      tb_error($sformatf("job completed %0d cycles after the lost sense, before the timeout",
                         first.complete_cycle - sense_b));
    if (first.complete_cycle > sense_b + 2500 + 1500)
      tb_error($sformatf("job completed %0d cycles after the lost sense", first.complete_cycle - sense_b));
    expect_counter(R_TIMEOUTS, 1, "TIMEOUTS");
    expect_counter(R_BLOCKED_DIES, 1, "BLOCKED_DIES");

    blocked = env.new_job(2, 1);
    blocked.channel[1] = first.channel[1];
    blocked.die[1] = first.die[1];
    if (blocked.channel[0] == blocked.channel[1]) blocked.channel[0] = (blocked.channel[1] + 3) % 16;
    blocked.plan[0][1] = PLAN_BLOCKED;
    fw.submit_one(blocked);
    env.wait_done();
    expect_status(blocked, ST_CORRECTED_SINGLE);

    fw.write_ok(R_DIE_UNBLOCK, blocked_die);
    flash.unblock(blocked_die);
    expect_counter(R_BLOCKED_DIES, 0, "BLOCKED_DIES after DIE_UNBLOCK");
    after = env.new_job(3, 1);
    after.channel[1] = first.channel[1];
    after.die[1] = first.die[1];
    if (after.channel[0] == after.channel[1]) after.channel[0] = (after.channel[1] + 5) % 16;
    fw.submit_one(after);
    env.wait_done();
    expect_status(after, ST_CORRECTED);

    lost = env.new_job(4, 1);
    lost.plan[0][0] = PLAN_NO_PACKET;
    fw.submit_one(lost);
    env.wait_done();
    expect_status(lost, ST_CORRECTED_SINGLE);
    expect_counter(R_TIMEOUTS, 2, "TIMEOUTS");
    expect_counter(R_BLOCKED_DIES, 1, "BLOCKED_DIES after a lost packet");

    // without DIE_UNBLOCK the block ends between 5 and 5.25 timeouts after the lost request
    begin
      ks_job later = env.new_job(5, 1);
      longint unsigned wake = lost.transfer_cycle[0] + 5 * 2000 + 2000 / 4 + 200;
      later.channel[0] = lost.channel[0];
      later.die[0] = lost.die[0];
      if (later.channel[1] == later.channel[0]) later.channel[1] = (later.channel[0] + 7) % 16;
      while (cycle < wake) @(posedge env.vif.clk);
      expect_counter(R_BLOCKED_DIES, 0, "BLOCKED_DIES after the block ended");
      fw.submit_one(later);
      env.wait_done();
      expect_status(later, ST_CORRECTED);
    end
    require({"replica outcome OUT_TIMEOUT", "replica outcome OUT_BLOCKED"});
    env.check_counters();
  endtask

  // a response after its request expired and the tag was reused
  task late_response();
    ks_job first;
    ks_job second;
    int die_b;
    env.bring_up(0, 1);
    fw.set_register(R_TIMEOUT, 2000);
    fw.reap_interval = 16;
    flash.late_delay_percent = 200;
    first = env.new_job(17, 1);
    first.plan[0][1] = PLAN_LATE_SENSE_RESPONSE;
    fw.submit_one(first);
    while (!first.completed) @(posedge env.vif.clk);
    second = env.new_job(17, 1);
    if (second.channel[0] == first.channel[1]) second.channel[0] = (second.channel[0] + 1) % 16;
    if (second.channel[1] == first.channel[1]) second.channel[1] = (second.channel[1] + 2) % 16;
    if (second.channel[0] == second.channel[1]) second.channel[1] = (second.channel[1] + 1) % 16;
    die_b = second.channel[1] * 8 + second.die[1];
    flash.die_sense_delay[die_b] = 1800;
    fw.submit_one(second);
    env.wait_done();
    expect_status(first, ST_CORRECTED_SINGLE);
    expect_status(second, ST_CORRECTED);
    if (flash.late_responses_sent != 1) tb_error("late response not sent");
    require({"late response", "replica outcome OUT_TIMEOUT"});
    env.check_counters();
  endtask

  // sense and transfer failures, retried in a later pass
  task flash_errors();
    ks_job jobs[$];
    ks_job job;
    env.bring_up(0, 1);
    job = env.new_job(1, 1);
    job.plan[0][0] = PLAN_SENSE_FAIL;
    jobs.push_back(job);
    job = env.new_job(2, 1);
    job.plan[0][1] = PLAN_TRANSFER_FAIL;
    jobs.push_back(job);
    job = env.new_job(3, 1);
    job.plan[0][0] = PLAN_SENSE_FAIL;
    job.plan[0][1] = PLAN_TRANSFER_FAIL;
    job.passes = 2;
    jobs.push_back(job);
    job = env.new_job(4, 1);
    job.plan[0][0] = PLAN_SENSE_FAIL;
    job.plan[0][1] = PLAN_SENSE_FAIL;
    job.plan[1][0] = PLAN_TRANSFER_FAIL;
    job.plan[1][1] = PLAN_SENSE_FAIL;
    job.passes = 2;
    jobs.push_back(job);
    job = env.new_job(5, 1);
    job.plan[0][1] = PLAN_TRANSFER_OK_RESPONSE;
    jobs.push_back(job);
    fw.submit(jobs);
    env.wait_done();
    expect_status(jobs[0], ST_CORRECTED_SINGLE);
    expect_status(jobs[1], ST_CORRECTED_SINGLE);
    expect_status(jobs[2], ST_CORRECTED);
    expect_status(jobs[3], ST_UNCORRECTABLE);
    expect_status(jobs[4], ST_CORRECTED);
    require({"replica outcome OUT_SENSE_FAIL", "late response", "sense of a later pass"});
    env.check_counters();
  endtask

  // erased pages: both, one, and one with the other timed out
  task erased();
    ks_job jobs[$];
    ks_job job;
    env.bring_up(0, 1);
    fw.set_register(R_TIMEOUT, 2000);
    job = env.new_job(1, 1);
    job.plan[0][0] = PLAN_ERASED;
    job.plan[0][1] = PLAN_ERASED;
    job.passes = 3;
    jobs.push_back(job);
    job = env.new_job(2, 1);
    job.plan[0][0] = PLAN_ERASED;
    jobs.push_back(job);
    job = env.new_job(3, 1);
    job.plan[0][1] = PLAN_ERASED;
    job.plan[0][0] = PLAN_SHORT;
    job.passes = 1;
    jobs.push_back(job);
    job = env.new_job(4, 1);
    job.plan[0][0] = PLAN_ERASED;
    job.plan[0][1] = PLAN_NO_SENSE_RESPONSE;
    job.plan[1][1] = PLAN_BLOCKED;
    job.passes = 2;
    jobs.push_back(job);
    fw.submit(jobs);
    env.wait_done();
    expect_status(jobs[0], ST_ERASED);
    expect_status(jobs[1], ST_CORRECTED_SINGLE);
    expect_status(jobs[2], ST_UNCORRECTABLE);
    expect_status(jobs[3], ST_CORRECTED_SINGLE);
    require({"status 2", "excluded 1", "replica outcome OUT_BLOCKED"});
    env.check_counters();
  endtask

  // a replica read from the wrong address
  task misdirected();
    ks_job jobs[$];
    ks_job job;
    env.bring_up(0, 1);
    // the small code has 512 checks, so the thresholds are scaled down from 4,096
    fw.set_register(R_GARBAGE_THRESHOLD, 237);
    fw.set_register(R_WEIGHT_THRESHOLD1, 12);
    fw.set_register(R_WEIGHT_THRESHOLD2, 20);
    fw.set_register(R_WEIGHT_THRESHOLD3, 32);
    job = env.new_job(1, 1);
    job.plan[0][1] = PLAN_MISDIRECTED;
    jobs.push_back(job);
    job = env.new_job(2, 1);
    job.plan[0][0] = PLAN_MISDIRECTED;
    jobs.push_back(job);
    job = env.new_job(3, 1);
    job.plan[0][0] = PLAN_MISDIRECTED;
    job.plan[0][1] = PLAN_ERASED;
    jobs.push_back(job);
    job = env.new_job(4, 1);
    job.plan[0][0] = PLAN_MISDIRECTED;
    job.plan[0][1] = PLAN_SENSE_FAIL;
    job.passes = 2;
    jobs.push_back(job);
    fw.submit(jobs);
    env.wait_done();
    expect_status(jobs[0], ST_CORRECTED_SINGLE);
    expect_status(jobs[1], ST_CORRECTED_SINGLE);
    expect_status(jobs[2], ST_UNCORRECTABLE);
    expect_status(jobs[3], ST_CORRECTED);
    require({"excluded 1", "excluded 2"});
    env.check_counters();
  endtask

  // data write error and a descriptor read error
  task host_errors();
    ks_job jobs[$];
    ks_job job;
    bit [31:0] value;
    longint unsigned start;
    env.bring_up(0, 1);
    job = env.new_job(1, 1);
    mem.write_error[(job.dest >> 5) + 2] = 1;
    jobs.push_back(job);
    jobs.push_back(env.new_job(2, 1));
    fw.submit(jobs);
    env.wait_done();
    expect_status(jobs[0], ST_HOST_ERROR);
    expect_status(jobs[1], ST_CORRECTED);

    // the fetch halts at the failing descriptor and resumes there
    jobs.delete();
    mem.read_error[(env.sq_base + 64 * fw.sq_tail) >> 5] = 1;
    fw.irq_enable = IRQ_COMPLETION;
    fw.write_ok(R_IRQ_ENABLE, IRQ_COMPLETION | IRQ_FETCH_ERROR);
    jobs.push_back(env.new_job(3, 1));
    jobs.push_back(env.new_job(4, 1));
    fw.stop_reaper();
    fw.submit(jobs);
    start = cycle;
    while (!env.vif.irq && cycle - start < 20000) @(posedge env.vif.clk);
    fw.read_ok(R_IRQ_STATUS, value);
    if (!value[1]) tb_error($sformatf("IRQ_STATUS %h after a descriptor read error", value));
    fw.read_ok(R_STATUS, value);
    if (!value[0]) tb_error($sformatf("STATUS %h, SQ_HALTED not set", value));
    fw.expect_reg(R_FETCH_ERR_INDEX, jobs[0].sq_index, "FETCH_ERR_INDEX");
    fw.expect_reg(R_SQ_HEAD, jobs[0].sq_index, "SQ_HEAD at the failed descriptor");
    foreach (jobs[i])
      if (jobs[i].sense_count[0] + jobs[i].sense_count[1] != 0)
        tb_error($sformatf("%s sensed while the fetch was halted", jobs[i].name()));
    mem.read_error.delete();
    fw.write_ok(R_IRQ_STATUS, IRQ_FETCH_ERROR);
    fw.write_ok(R_HALT_CLEAR, 1);
    fork
      fw.reaper();
    join_none
    env.wait_done();
    expect_status(jobs[0], ST_CORRECTED);
    expect_status(jobs[1], ST_CORRECTED);
    sb.hit("fetch halted and resumed");
    require({"data write error", "status 5", "fetch halted and resumed"});
    env.check_counters();
  endtask

  // a transfer on every port, as if the other side had not seen the reset yet
  function void offer_all();
    env.vif.csr_awvalid <= 1;
    env.vif.csr_wvalid <= 1;
    env.vif.csr_bready <= 1;
    env.vif.csr_arvalid <= 1;
    env.vif.csr_rready <= 1;
    env.vif.m_awready <= 1;
    env.vif.m_wready <= 1;
    env.vif.m_bvalid <= 1;
    env.vif.m_arready <= 1;
    env.vif.m_rvalid <= 1;
    env.vif.freq_ready <= 1;
    env.vif.fresp_valid <= 1;
    env.vif.s_tvalid <= '1;
  endfunction

  function bit any_handshake_ready();
    return env.vif.csr_awready || env.vif.csr_wready || env.vif.csr_bvalid || env.vif.csr_arready ||
        env.vif.csr_rvalid || env.vif.m_awvalid || env.vif.m_wvalid || env.vif.m_bready ||
        env.vif.m_arvalid || env.vif.m_rready || env.vif.irq || env.vif.freq_valid ||
        env.vif.fresp_ready || env.vif.s_tready != 0;
  endfunction

  // reset with jobs in flight, offered transfers in its first cycle, then an access in the first
  // cycle after it that is taken in the second
  task reset_traffic();
    ks_job jobs[$];
    bit [31:0] value;
    env.bring_up(0, 1);
    mem.set_busy();
    flash.set_busy();
    for (int i = 0; i < 8; i++) jobs.push_back(env.new_job(i, 1));
    fw.submit(jobs);
    while (sb.completions < 2) @(posedge env.vif.clk);
    repeat (env.rng.range(10, 300)) @(posedge env.vif.clk);
    if (sb.active.num() == 0) tb_error("reset test: no job in flight at the reset");

    // flash-side inputs keep toggling in reset and must be ignored, the AXI valids stay low as AXI requires
    fw.stop_reaper();
    flash.paused = 1;
    mem.paused = 1;
    $display("[%0d] reset with %0d jobs in flight", cycle, sb.active.num());
    env.vif.rst_n <= 0;
    offer_all();
    for (int c = 0; c < 12; c++) begin
      @(posedge env.vif.clk);
      if (c == 0 && any_handshake_ready()) tb_error("a port takes a transfer in the first cycle of reset");
      env.drive_idle();
      env.vif.fcredit <= 1;
      env.vif.fresp_valid <= 1;
      env.vif.fresp_id <= 24'(env.rng.word());
      env.vif.s_tvalid <= '1;
      env.vif.s_tlast <= 4'(env.rng.word());
    end
    sb.on_reset();
    fw.forget();
    fw.idle_csr();
    env.drive_idle();

    // first cycle after reset: a csr read and write, a stale response and a stale packet
    $display("[%0d] reset released", cycle);
    begin
      bit ar_done = 0;
      bit aw_done = 0;
      bit w_done = 0;
      bit b_done = 0;
      bit r_done = 0;
      bit resp_done = 0;
      int beats = 0;
      env.vif.rst_n <= 1;
      env.vif.csr_arvalid <= 1;
      env.vif.csr_araddr <= R_ID;
      env.vif.csr_rready <= 1;
      env.vif.csr_awvalid <= 1;
      env.vif.csr_awaddr <= R_IRQ_ENABLE;
      env.vif.csr_wvalid <= 1;
      env.vif.csr_wdata <= 1;
      env.vif.csr_wstrb <= 4'hF;
      env.vif.csr_bready <= 1;
      env.vif.fresp_valid <= 1;
      env.vif.fresp_id <= 24'h05_0123;
      env.vif.fresp_status <= 0;
      env.vif.s_tvalid[0] <= 1;
      env.vif.s_tuser[0] <= 16'h0_7FF;
      env.vif.s_tdata[0] <= 64'h0123_4567_89AB_CDEF;
      env.vif.s_tlast[0] <= 0;
      for (int c = 0; c < 200 && !(ar_done && r_done && aw_done && w_done && b_done && resp_done && beats == 4); c++) begin
        @(posedge env.vif.clk);
        if (c == 0 && any_handshake_ready()) tb_error("a port takes a transfer in the first cycle after reset");
        if (c == 1) begin
          if (!env.vif.fresp_ready) tb_error("flash response not accepted in the second cycle after reset");
          if (!env.vif.m_bready || !env.vif.m_rready) tb_error("host master not ready in the second cycle after reset");
          if (!env.vif.csr_arready || !env.vif.csr_awready || !env.vif.csr_wready)
            tb_error("csr access not accepted in the second cycle after reset");
          if (!env.vif.s_tready[0]) tb_error("stream beat not accepted in the second cycle after reset");
        end
        if (env.vif.csr_arvalid && env.vif.csr_arready) begin
          ar_done = 1;
          env.vif.csr_arvalid <= 0;
        end
        if (env.vif.csr_rvalid && env.vif.csr_rready) begin
          r_done = 1;
          env.vif.csr_rready <= 0;
          if (env.vif.csr_rdata != ID_VALUE) tb_error($sformatf("ID after reset reads %h", env.vif.csr_rdata));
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
          if (env.vif.csr_bresp != RESP_OKAY) tb_error("IRQ_ENABLE write after reset refused");
        end
        if (env.vif.fresp_valid && env.vif.fresp_ready) begin
          resp_done = 1;
          env.vif.fresp_valid <= 0;
        end
        if (env.vif.s_tvalid[0] && env.vif.s_tready[0]) begin
          beats++;
          env.vif.s_tlast[0] <= beats == 3;
          env.vif.s_tvalid[0] <= beats < 4;
        end
      end
      if (!(ar_done && r_done && aw_done && w_done && b_done && resp_done && beats == 4))
        tb_error($sformatf("accesses after reset incomplete: ar %0d r %0d aw %0d w %0d b %0d resp %0d beats %0d",
                           ar_done, r_done, aw_done, w_done, b_done, resp_done, beats));
      fw.idle_csr();
      env.drive_idle();
      env.vif.rst_n <= 1;
    end
    flash.reset_state();
    mem.clear_traffic();
    flash.paused = 0;
    mem.paused = 0;
    flash.dropped_expected = 1;
    flash.late_responses_sent = 1;
    flash.short_sent = 0;
    flash.long_sent = 0;
    fw.expect_reg(R_IRQ_ENABLE, 1, "IRQ_ENABLE written after reset");
    fw.expect_reg(R_FLASH_CREDITS, env.build.credits, "FLASH_CREDITS after reset");
    fw.expect_reg(R_CTRL, 0, "CTRL after reset");
    fw.expect_reg(R_JOBS_COMPLETED, 0, "JOBS_COMPLETED after reset");
    fw.expect_reg(R_DROPPED_PACKETS, 1, "DROPPED_PACKETS after the stale packet");
    fw.expect_reg(R_LATE_RESPONSES, 1, "LATE_RESPONSES after the stale response");
    fw.expect_reg(R_CODE_STATUS, 0, "CODE_STATUS after reset");
    fw.write_ok(R_IRQ_ENABLE, 0);

    // the block works again after a fresh bring-up
    sb.accepted = 0;
    sb.rejected = 0;
    sb.completions = 0;
    fw.model_defaults();
    void'(ks_code_make_test(2, KS_TEST_SMALL, 1));
    fw.load_code(1, 2);
    fw.setup_rings(env.sq_base, 5, env.cq_base, 5);
    fork
      fw.reaper();
    join_none
    jobs.delete();
    for (int i = 0; i < 4; i++) jobs.push_back(env.new_job(i, 1));
    fw.submit(jobs);
    env.wait_done();
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    require({"job dropped by reset"});
    env.check_counters();
  endtask

  // replicas on two dies of different channels, taken from a shuffled list of free dies
  function void take_dies(ks_job job, ref int dies[$]);
    int first = dies.pop_front();
    job.channel[0] = first / 8;
    job.die[0] = first % 8;
    foreach (dies[i])
      if (dies[i] / 8 != first / 8) begin
        job.channel[1] = dies[i] / 8;
        job.die[1] = dies[i] % 8;
        dies.delete(i);
        break;
      end
  endfunction

  // A packet stalls past its timeout and resumes once its slot serves other jobs. Packets queued
  // behind it on its port end in time or after their own expiry.
  task stall_resume();
    ks_job jobs[$];
    ks_job stalled;
    int dies[$];
    longint unsigned last_transfer = 0;
    env.bring_up(0, 1);
    fw.set_register(R_TIMEOUT, 2000);

    // dies drawn without repeats
    for (int d = 0; d < 128; d++) dies.push_back(d);
    for (int i = 127; i > 0; i--) begin
      int j = env.rng.below(i + 1);
      int swap = dies[i];
      dies[i] = dies[j];
      dies[j] = swap;
    end

    stalled = env.new_job(1, 1);
    take_dies(stalled, dies);
    stalled.plan[0][1] = PLAN_STALL_EXPIRE;
    fw.submit_one(stalled);
    while (stalled.transfer_cycle[1] == 0) @(posedge env.vif.clk);
    repeat (2200) @(posedge env.vif.clk);
    // every second job reads replica A from the die of the job before it, so it waits for that
    // die and meets it blocked when the job before it has an expired transfer
    for (int i = 0; i < 2 * env.build.slots; i++) begin
      ks_job job = env.new_job(i + 2, 1);
      take_dies(job, dies);
      if (i % 2 == 1 && jobs[i-1].channel[1] != job.channel[1]) begin
        job.channel[0] = jobs[i-1].channel[1];
        job.die[0] = jobs[i-1].die[1];
      end
      jobs.push_back(job);
    end
    fw.submit(jobs);
    env.wait_done();

    // replica A may itself be queued behind the stall, so only B's timeout is certain
    if (!(ks_job_field(stalled.model, KS_JF_FLAGS) & FL_TIMEOUT_B))
      tb_error("stalled replica B did not time out");
    foreach (jobs[i])
      for (int r = 0; r < 2; r++)
        if (jobs[i].transfer_cycle[r] > last_transfer) last_transfer = jobs[i].transfer_cycle[r];
    $display("stall_resume: packets queued behind the stalled one, %0d delivered and %0d expired",
             flash.queued_delivered, flash.queued_expired);

    // stalled and held packets end within 4 timeouts of their transfers
    while (cycle < last_transfer + 4 * 2000 || cycle < stalled.transfer_cycle[1] + 3 * 2000)
      @(posedge env.vif.clk);
    if (flash.waiting.size() != 0) tb_error($sformatf("%0d packets still queued at the end", flash.waiting.size()));
    for (int p = 0; p < env.build.ports; p++)
      if (flash.active[p] != null) tb_error($sformatf("packet still streaming on port %0d at the end", p));
    require({"stalled packet resumed after expiry", "slot reused under a stalled packet", "replica outcome OUT_TIMEOUT",
             "packet queued behind a stalled one delivered", "packet queued behind a stalled one expired",
             "die blocked by an earlier expiry"});
    env.check_counters();
  endtask

  // a new version of a code is committed while jobs are bound to the old one
  task code_swap();
    ks_job old_jobs[$];
    ks_job new_jobs[$];
    bit [31:0] accepted;
    int resp;
    longint unsigned start;
    env.bring_up(0, 1);
    flash.sense_delay_min = 300;
    flash.sense_delay_max = 900;
    for (int i = 0; i < 6; i++) old_jobs.push_back(env.new_job(i, 1));
    fw.submit(old_jobs);
    start = cycle;
    do fw.read_ok(R_JOBS_ACCEPTED, accepted); while (accepted < 6 && cycle - start < 20000);
    void'(ks_code_make_test(3, 1, 7));
    fw.load_code(1, 3);
    if (sb.active.num() == 0) tb_error("code swap: no job in flight during the commit");

    // the old version has jobs bound, so its window refuses writes
    fw.write_ok(R_CODE_SELECT, 1 | ((fw.current_version[1] ^ 1) << 4));
    fw.write(R_CODE_DATA, 0, resp);
    if (sb.active.num() > 0 && resp != RESP_SLVERR)
      tb_error($sformatf("write to a code version with jobs bound: response %0d", resp));
    for (int i = 0; i < 6; i++) new_jobs.push_back(env.new_job(i + 10, 1));
    fw.submit(new_jobs);
    env.wait_done();
    foreach (old_jobs[i]) begin
      expect_status(old_jobs[i], ST_CORRECTED);
      if (old_jobs[i].data_bytes != 128) tb_error("old job not bound to the first code");
    end
    foreach (new_jobs[i]) begin
      expect_status(new_jobs[i], ST_CORRECTED);
      if (new_jobs[i].code_slot != 3) tb_error("new job not bound to the new code");
    end
    require({"status 0"});
    env.check_counters();
  endtask

  // the large build with four ports and 128 tags
  task large_smoke();
    ks_job jobs[$];
    env.bring_up(0, 1);
    for (int i = 0; i < 6; i++) jobs.push_back(env.new_job(100 + i, 1));
    fw.submit(jobs);
    env.wait_done();
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    env.check_counters();
  endtask
endclass
