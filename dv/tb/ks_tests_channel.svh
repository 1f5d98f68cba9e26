class ks_channel_tests extends ks_ring_tests;
  // A burst covers its columns from the offset into the first one on. A first column of -1 means
  // no burst.
  typedef struct {
    int code_id;
    int start[2];
    int columns[2];
    int offset[2];
    int passes;
    int snr_mdb;
  } burst_case_t;

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1;
    case (name)
      "burst": burst();
      default: super.run_more(name, found);
    endcase
  endtask

  function burst_case_t burst_case(int code_id, int start_a, int columns_a, int start_b,
                                   int columns_b, int passes = 1);
    burst_case_t item;
    item.code_id = code_id;
    item.start = '{start_a, start_b};
    item.columns = '{columns_a, columns_b};
    item.offset = '{0, 0};
    item.passes = passes;
    item.snr_mdb = code_id == 0 ? 8000 : 9000;
    return item;
  endfunction

  // A burst replaces the stored bits of whole columns with bits of no codeword, so the replica
  // reads them confidently wrong about half the time. Bursts of one to six columns on either
  // replica or both move the syndrome weights apart, which gives every replica weight, and
  // bursts on the same columns of both replicas leave the decode without a good copy of them.
  task burst();
    burst_case_t cases[$];
    ks_job jobs[$];

    env.bring_up(1, 1);
    fw.set_recipe_valid('h3);
    fw.program_recipe(1, 1, 24'h04_02_FE);

    // test code, Z of 128, information columns 0 to 7 and parity columns 8 to 11
    cases.push_back(burst_case(1, 1, 1, -1, 0));
    cases.push_back(burst_case(1, 2, 2, -1, 0));
    cases.push_back(burst_case(1, 9, 3, -1, 0));
    cases.push_back(burst_case(1, -1, 0, 4, 2));
    cases.push_back(burst_case(1, 0, 2, 0, 2, 2));
    cases.push_back(burst_case(1, 0, 2, 6, 2));
    cases.push_back(burst_case(1, 0, 2, 7, 2));
    cases[$].offset = '{64, 104};
    cases.push_back(burst_case(1, 1, 6, -1, 0));

    // default code, Z of 256, parity columns 128 to 143
    cases.push_back(burst_case(0, 10, 1, -1, 0));
    cases[$].offset[0] = 128;
    cases.push_back(burst_case(0, 10, 1, -1, 0));
    cases.push_back(burst_case(0, -1, 0, 142, 2));
    cases.push_back(burst_case(0, 140, 1, 20, 1));

    foreach (cases[i]) begin
      ks_job job = env.new_job(i + 2, cases[i].code_id);
      int z = ks_code_param(sb.code_slot[cases[i].code_id], KS_P_Z);
      job.channel_kind = KS_CH_BURST;
      job.snr_mdb = cases[i].snr_mdb;
      job.passes = cases[i].passes;
      job.recipe = cases[i].passes > 1 ? 1 : 0;
      job.iterations = 12;
      for (int r = 0; r < 2; r++) begin
        if (cases[i].start[r] < 0) continue;
        job.burst_start[r] = cases[i].start[r] * z + cases[i].offset[r];
        job.burst_length[r] = cases[i].columns[r] * z - cases[i].offset[r];
      end
      jobs.push_back(job);
    end
    fw.submit(jobs);
    env.wait_done(400000);

    foreach (jobs[i]) begin
      int model = jobs[i].model;
      if (!jobs[i].completed || model < 0) continue;
      for (int r = 0; r < 2; r++)
        if (jobs[i].burst_length[r] > 0)
          sb.hit($sformatf("burst replica weight %0d", ks_job_field(model, KS_JF_WEIGHT_A + r)));
      $display("burst job %0d: code %0d, bursts %0d+%0d and %0d+%0d, status %0d after %0d passes, %0d iterations",
               i, jobs[i].code_id, jobs[i].burst_start[0], jobs[i].burst_length[0], jobs[i].burst_start[1],
               jobs[i].burst_length[1], ks_job_field(model, KS_JF_STATUS), ks_job_field(model, KS_JF_PASSES),
               ks_job_field(model, KS_JF_ITERATIONS));
      $display("burst job %0d: syndrome weights %0d and %0d, weights %0d and %0d, excluded %0d", i,
               ks_job_field(model, KS_JF_SYNDROME_A), ks_job_field(model, KS_JF_SYNDROME_B),
               ks_job_field(model, KS_JF_WEIGHT_A), ks_job_field(model, KS_JF_WEIGHT_B),
               ks_job_field(model, KS_JF_EXCLUDED));
    end
    require({"sense with a burst", "burst replica weight 0", "burst replica weight 1",
             "burst replica weight 2", "burst replica weight 3", "status 0", "status 1", "status 3",
             "excluded 1", "excluded 2", "sense of a later pass", "data compared with the model"});
    env.check_counters();
  endtask
endclass
