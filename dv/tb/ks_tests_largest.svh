class ks_largest_tests extends ks_channel_tests;
  localparam int SLOT_Z256 = 5;
  localparam int SLOT_Z128 = 6;
  localparam int LARGEST_NB = 160;
  localparam int LARGEST_E = 640;

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1;
    case (name)
      "largest": largest();
      default: super.run_more(name, found);
    endcase
  endtask

  function void check_size(int slot, int z);
    int bytes = (LARGEST_NB - 16) * z / 8;
    if (ks_code_param(slot, KS_P_Z) != z || ks_code_param(slot, KS_P_MB) != 16 ||
        ks_code_param(slot, KS_P_NB) != LARGEST_NB || ks_code_param(slot, KS_P_E) != LARGEST_E ||
        ks_code_param(slot, KS_P_DATA_BYTES) != bytes)
      tb_error($sformatf("largest code at Z of %0d: Z %0d, Mb %0d, Nb %0d, %0d circulants, %0d data bytes",
                         z, ks_code_param(slot, KS_P_Z), ks_code_param(slot, KS_P_MB),
                         ks_code_param(slot, KS_P_NB), ks_code_param(slot, KS_P_E),
                         ks_code_param(slot, KS_P_DATA_BYTES)));
  endfunction

  function ks_job largest_job(int tag, int code_id, int snr_mdb, int passes, int iterations);
    ks_job job = env.new_job(tag, code_id);
    job.snr_mdb = snr_mdb;
    job.passes = passes;
    job.recipe = passes > 1 ? 1 : 0;
    job.iterations = iterations;
    return job;
  endfunction

  // Jobs on the largest code that the specification allows (Nb of 160, 640 circulants) at Z of
  // 256 (code 0, 4,608 data bytes) and at Z of 128 (code 1, 2,304 data bytes), loaded through the
  // code window. Every completion and data byte is compared with the model.
  task largest();
    ks_job jobs[$];
    int expected[$];
    int no_decode[$];
    bit later[$];
    int loads = 0;

    env.bring_up(0, 0);
    if (ks_code_make_test(SLOT_Z256, KS_TEST_LARGEST | KS_TEST_Z256, 1) != 0 ||
        ks_code_make_test(SLOT_Z128, KS_TEST_LARGEST, 1) != 0)
      tb_error("largest: the model refused its codes");
    check_size(SLOT_Z256, 256);
    check_size(SLOT_Z128, 128);
    fw.load_code(0, SLOT_Z256);
    fw.load_code(1, SLOT_Z128);
    fw.set_recipe_valid('h3);
    fw.program_recipe(1, 1, 24'h04_02_FE);

    // corrected in pass 0
    jobs.push_back(largest_job(3, 0, 3000, 1, 12));
    expected.push_back(ST_CORRECTED);
    no_decode.push_back(0);
    later.push_back(0);
    jobs.push_back(largest_job(4, 1, 3000, 1, 12));
    expected.push_back(ST_CORRECTED);
    no_decode.push_back(0);
    later.push_back(0);

    // both senses of pass 0 fail, so pass 1 decodes with the recipe's offsets
    jobs.push_back(largest_job(5, 0, 3000, 2, 12));
    jobs[$].plan[0][0] = PLAN_SENSE_FAIL;
    jobs[$].plan[0][1] = PLAN_SENSE_FAIL;
    expected.push_back(ST_CORRECTED);
    no_decode.push_back(1);
    later.push_back(1);

    // replica B alone fails pass 0, and both replicas correct in pass 1
    jobs.push_back(largest_job(6, 1, 2800, 2, 12));
    jobs[$].plan[0][0] = PLAN_ERASED;
    expected.push_back(ST_CORRECTED);
    no_decode.push_back(0);
    later.push_back(1);

    // every pass runs its whole budget
    jobs.push_back(largest_job(7, 1, 0, 2, 4));
    expected.push_back(ST_UNCORRECTABLE);
    no_decode.push_back(0);
    later.push_back(0);

    // one replica excluded
    jobs.push_back(largest_job(8, 0, 6000, 1, 12));
    jobs[$].plan[0][1] = PLAN_MISDIRECTED;
    expected.push_back(ST_CORRECTED_SINGLE);
    no_decode.push_back(0);
    later.push_back(0);
    jobs.push_back(largest_job(9, 1, 6000, 1, 12));
    jobs[$].plan[0][0] = PLAN_ERASED;
    expected.push_back(ST_CORRECTED_SINGLE);
    no_decode.push_back(0);
    later.push_back(0);

    // near the two-replica threshold, where the model decides the outcome
    jobs.push_back(largest_job(10, 0, 1500, 2, 20));
    expected.push_back(-1);
    no_decode.push_back(0);
    later.push_back(0);

    fw.submit(jobs);
    env.wait_done(1000000);

    foreach (jobs[i]) begin
      int model = jobs[i].model;
      if (expected[i] >= 0) expect_status(jobs[i], expected[i]);
      if (!jobs[i].completed || model < 0) continue;
      if (later[i] && ks_job_field(model, KS_JF_PASSES) != 2)
        tb_error($sformatf("%s: the model ends it after %0d passes, the test was built for 2", jobs[i].name(),
                           ks_job_field(model, KS_JF_PASSES)));
      loads += ks_job_field(model, KS_JF_PASSES) - no_decode[i];
      $display("largest job %0d: code %0d, %0d mdB, status %0d after %0d passes, %0d iterations, syndrome weights %0d and %0d, excluded %0d",
               i, jobs[i].code_id, jobs[i].snr_mdb, ks_job_field(model, KS_JF_STATUS),
               ks_job_field(model, KS_JF_PASSES), ks_job_field(model, KS_JF_ITERATIONS),
               ks_job_field(model, KS_JF_SYNDROME_A), ks_job_field(model, KS_JF_SYNDROME_B),
               ks_job_field(model, KS_JF_EXCLUDED));
    end

    // every load is of the largest code, one for each pass that decoded
    if (load_records.size() != loads)
      tb_error($sformatf("the mapper probe saw %0d loads, the model decoded %0d passes", load_records.size(), loads));
    foreach (load_records[i])
      if (load_records[i].columns != LARGEST_NB)
        tb_error($sformatf("load %0d wrote %0d columns, expected %0d", i, load_records[i].columns, LARGEST_NB));
    if (status_checkers_bound && status_check_count(CHECK_PASS_RESULT) != loads)
      tb_error($sformatf("the writeback reported %0d pass results, the model decoded %0d passes",
                         status_check_count(CHECK_PASS_RESULT), loads));

    require({"status 0", "status 1", "status 3", "excluded 1", "excluded 2", "sense of a later pass",
             "data compared with the model"});
    env.check_counters();
  endtask
endclass
