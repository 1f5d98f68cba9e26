class ks_backpressure_tests extends ks_load_tests;
  localparam int SLOT_Z128 = 5;
  localparam int SLOT_Z256 = 6;
  localparam int PARAM_ENCODABLE = 10;

  int stream_beats[4];
  int stream_waits[4];
  bit watching;

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1;
    case (name)
      "backpressure": backpressure();
      default: super.run_more(name, found);
    endcase
  endtask

  task watch_streams();
    watching = 1;
    while (watching) begin
      @(posedge env.vif.clk);
      for (int p = 0; p < env.build.ports; p++) begin
        if (env.vif.rst_n && env.vif.s_tvalid[p] && env.vif.s_tready[p]) stream_beats[p]++;
        if (env.vif.rst_n && env.vif.s_tvalid[p] && !env.vif.s_tready[p]) stream_waits[p]++;
      end
    end
  endtask

  // Information columns of 8 circulants at Z of 128 and of 16 at Z of 256 take the syndrome
  // accumulator longer than their beats, so packets at one beat a cycle must be held back by the
  // block itself. Every completion and data byte is compared with the model.
  task backpressure();
    ks_job jobs[$];
    int total = 3 * env.build.slots + 4;
    int submitted = 0;
    int waits = 0;

    env.bring_up(0, 0);
    if (ks_code_make_dense(SLOT_Z128, 128, 12, 36, 8, 1, 11) != 0 ||
        ks_code_make_dense(SLOT_Z256, 256, 16, 28, 16, 1, 12) != 0 ||
        !ks_code_param(SLOT_Z128, PARAM_ENCODABLE) || !ks_code_param(SLOT_Z256, PARAM_ENCODABLE))
      tb_error("backpressure: the model refused its codes");
    fw.load_code(1, SLOT_Z128);
    fw.load_code(2, SLOT_Z256);
    flash.beat_gap_percent = 0;
    flash.transfer_delay_min = 1;
    flash.transfer_delay_max = 20;
    fork
      watch_streams();
    join_none

    while (submitted < total) begin
      ks_job batch[$];
      int count = env.rng.range(2, 6);
      for (int i = 0; i < count && submitted < total; i++) begin
        ks_job job = env.new_job(free_tag_except(batch), env.rng.chance(60) ? 1 : 2);
        job.snr_mdb = env.rng.range(6000, 9000);
        job.iterations = env.rng.range(4, 12);
        batch.push_back(job);
        submitted++;
      end
      fw.submit(batch);
      foreach (batch[i]) jobs.push_back(batch[i]);
      repeat (env.rng.range(50, 400)) @(posedge env.vif.clk);
      while (sb.active.num() >= 2 * env.build.slots) @(posedge env.vif.clk);
    end
    env.wait_done(400000);
    watching = 0;

    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    for (int p = 0; p < env.build.ports; p++) begin
      $display("backpressure %s: stream port %0d carried %0d beats, tready low under a valid beat in %0d cycles",
               env.build.name, p, stream_beats[p], stream_waits[p]);
      waits += stream_waits[p];
      if (stream_beats[p] == 0) tb_error($sformatf("stream port %0d carried no beat", p));
    end
    $display("backpressure %s: tready low under a valid beat in %0d cycles over %0d jobs",
             env.build.name, waits, jobs.size());
    if (waits == 0) tb_error("the block never held tready low under a valid beat");
    else sb.hit("tready low under a valid beat");
    require({"status 0"});
    env.check_counters();
  endtask
endclass
