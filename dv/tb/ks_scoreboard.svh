class ks_scoreboard;
  build_t build;
  ks_host_memory mem;
  ks_flash_backend flash;

  ks_job jobs[$];
  ks_job active[int];
  ks_job rejects[$];

  // firmware settings that decide descriptor checks and sense offsets
  int recipe_offsets[16][8];
  int recipe_valid = 1;
  int code_slot[4];
  bit code_valid[4];

  // completion ring
  longint unsigned cq_base;
  int cq_size;
  int cq_tail;
  int cq_phase;
  int cq_head_written;
  bit [255:0] written[int];

  // Completion writes wait for their responses in order. An entry whose write failed is written
  // again once the test opens the retry by HALT_CLEAR: with its own index and data where the ring
  // was not moved since posting halted, or else as the next entry of the new ring.
  int posted_index[$];
  bit [255:0] posted_entry[$];
  int failed_index[$];
  bit [255:0] failed_entry[$];
  longint unsigned halt_cycle;
  bit retry_open;
  bit ring_moved;

  // The specification gives no cycle by which posting halts after an error response, so a write
  // address taken up to this many cycles later is still counted as posted before the halt.
  localparam int HALT_SLACK = 8;

  int accepted;
  int rejected;
  int completions;
  int reaped_entries;
  int covered[string];
  ks_cal_scoreboard cal;
  ks_track_scoreboard track;
  ks_window_judge judge;

  bit irq_completion_enabled;
  longint unsigned irq_deadline;
  longint unsigned irq_armed_cycle;
  longint unsigned irq_high_cycle;

  function new(build_t build_value);
    build = build_value;
    cal = new(this);
    track = new(this);
  endfunction

  function void hit(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function int hits(string name);
    return covered.exists(name) ? covered[name] : 0;
  endfunction

  function ks_job job_of_tag(int tag);
    return active.exists(tag) ? active[tag] : null;
  endfunction

  function int outstanding();
    return active.num() + rejects.size();
  endfunction

  function void ring_config(longint unsigned base, int size);
    if (halt_cycle != 0) ring_moved = 1;
    cq_base = base;
    cq_size = size;
    cq_tail = 0;
    cq_phase = 1;
    cq_head_written = 0;
    written.delete();
  endfunction

  function void on_reset();
    foreach (active[tag]) begin
      active[tag].completed = 1;
      hit("job dropped by reset");
    end
    active.delete();
    rejects.delete();
    written.delete();
    posted_index.delete();
    posted_entry.delete();
    failed_index.delete();
    failed_entry.delete();
    halt_cycle = 0;
    retry_open = 0;
    ring_moved = 0;
    code_valid = '{default: 0};
    irq_completion_enabled = 0;
    irq_deadline = 0;
    cal.on_reset();
    track.on_reset();
  endfunction

  // descriptor checks, the first failing one gives the cause
  function int reject_cause(ks_job job);
    if (job.tag >= build.tags) return CAUSE_TAG_RANGE;
    if (active.exists(job.tag)) return CAUSE_TAG_BUSY;
    if (job.code_id > 3 || !code_valid[job.code_id]) return CAUSE_CODE;
    if (job.passes == 0 || job.passes > 8) return CAUSE_PASSES;
    if (job.recipe > 15 || !recipe_valid[job.recipe]) return CAUSE_RECIPE;
    if (job.channel[0] > 15 || job.channel[1] > 15 || job.die[0] > 7 || job.die[1] > 7)
      return CAUSE_LOCATOR;
    if (job.channel[0] == job.channel[1]) return CAUSE_SAME_CHANNEL;
    if (job.dest[4:0] != 0) return CAUSE_DEST_ALIGN;
    return CAUSE_NONE;
  endfunction

  function void on_submit(ks_job job);
    job.submit_cycle = cycle;
    job.pass_start_cycle = cycle;
    jobs.push_back(job);
    job.cause = reject_cause(job);
    job.accept = job.cause == CAUSE_NONE;
    if (!job.accept) begin
      rejects.push_back(job);
      hit($sformatf("reject cause %0d", job.cause));
      return;
    end
    job.code_slot = code_slot[job.code_id];
    if (job.frame < 0) job.frame = ks_frame_new_data(job.code_slot, job.seed);
    for (int r = 0; r < 2; r++)
      void'(ks_frame_locator(job.frame, r, job.channel[r], job.die[r], job.block[r], job.page[r]));
    job.model = ks_job_new(job.code_slot, job.frame, job.passes, job.iterations);
    job.data_bytes = ks_code_param(job.code_slot, KS_P_DATA_BYTES);
    if (job.model < 0 || job.frame < 0) tb_error($sformatf("%s: model refused the job", job.name()));
    active[job.tag] = job;
    accepted++;
  endfunction

  function void open_pass(ks_job job, int pass);
    job.pass_open = pass;
    job.settled = '{0, 0};
    for (int r = 0; r < 2; r++) if (job.plan[pass][r] == PLAN_BLOCKED) settle(job, pass, r, OUT_BLOCKED);
  endfunction

  function void settle(ks_job job, int pass, int replica, outcome_e outcome);
    if (job.pass_open != pass || job.settled[replica] || job.completed) return;
    job.settled[replica] = 1;
    job.outcome[replica] = outcome;
    hit($sformatf("replica outcome %s", outcome.name()));
    if (job.settled[0] && job.settled[1]) evaluate(job);
  endfunction

  function void evaluate(ks_job job);
    int done = ks_job_pass(job.model, job.outcome[0], job.outcome[1]);
    job.passes_evaluated++;
    job.pass_start_cycle = cycle;
    for (int r = 0; r < 2; r++)
      case (job.outcome[r])
        OUT_TIMEOUT: job.outcome_flags |= FL_TIMEOUT_A << r;
        OUT_SHORT, OUT_LONG: job.outcome_flags |= FL_PACKET_A << r;
        OUT_SENSE_FAIL: job.outcome_flags |= FL_SENSE_FAIL_A << r;
        OUT_BLOCKED: job.outcome_flags |= FL_BLOCKED_A << r;
        default: ;
      endcase
    if (done < 0) tb_error($sformatf("%s: model refused pass %0d", job.name(), job.pass_open));
    if (done == 1) job.model_done = 1;
    else if (job.passes_evaluated >= job.passes)
      tb_error($sformatf("%s: model not done after %0d passes", job.name(), job.passes));
  endfunction

  // host writes: completions on id 1, data on id 2
  function int on_write_burst(int id, longint unsigned addr, int len, longint unsigned aw_cycle,
                              ref ks_host_memory::beat_t beats[$], input int resp);
    if (id == AXI_COMPLETION) begin
      if (len != 0) tb_error($sformatf("completion write of %0d beats", len + 1));
      if (beats[0].strb != '1) tb_error($sformatf("completion write strobes %h", beats[0].strb));
      if (retry_open && failed_index.size() > 0 && ring_moved) begin
        bit [255:0] entry = failed_entry.pop_front();
        entry[31:24] = 8'(cq_phase);
        void'(failed_index.pop_front());
        if (addr != cq_base + 32 * cq_tail)
          tb_error($sformatf("completion written at %h, expected the failed entry of tag %0d as entry %0d of the moved ring at %h",
                             addr, entry[15:0], cq_tail, cq_base + 32 * cq_tail));
        else if (beats[0].data != entry)
          tb_error($sformatf("failed entry of tag %0d written to the moved ring as %h, expected %h", entry[15:0],
                             beats[0].data, entry));
        else hit("failed completion written to a moved ring");
        if ((cq_tail + 1) % cq_size == cq_head_written)
          tb_error($sformatf("failed completion written at entry %0d of a full ring (head %0d)", cq_tail,
                             cq_head_written));
        posted_index.push_back(cq_tail);
        posted_entry.push_back(entry);
        written[cq_tail] = beats[0].data;
        next_entry();
        if (failed_index.size() == 0) posting_resumed();
        return -1;
      end
      if (retry_open && failed_index.size() > 0) begin
        if (addr != cq_base + 32 * failed_index[0])
          tb_error($sformatf("completion written at %h before failed entry %0d was written again", addr,
                             failed_index[0]));
        else if (beats[0].data != failed_entry[0])
          tb_error($sformatf("failed entry %0d written again as %h, first as %h", failed_index[0], beats[0].data,
                             failed_entry[0]));
        else hit("failed completion written again");
        posted_index.push_back(failed_index.pop_front());
        posted_entry.push_back(failed_entry.pop_front());
        if (failed_index.size() == 0) posting_resumed();
        return -1;
      end
      if (halt_cycle != 0 && !retry_open && aw_cycle > halt_cycle + HALT_SLACK)
        tb_error($sformatf("completion written at entry %0d %0d cycles after a failed completion write halted posting",
                           cq_tail, aw_cycle - halt_cycle));
      posted_index.push_back(cq_tail);
      posted_entry.push_back(beats[0].data);
      if (addr != cq_base + 32 * cq_tail)
        tb_error($sformatf("completion written at %h, expected entry %0d at %h", addr, cq_tail,
                           cq_base + 32 * cq_tail));
      if ((cq_tail + 1) % cq_size == cq_head_written)
        tb_error($sformatf("completion written at entry %0d of a full ring (head %0d)", cq_tail,
                           cq_head_written));
      written[cq_tail] = beats[0].data;
      check_entry(beats[0].data, aw_cycle);
      next_entry();
      return -1;
    end

    begin
      longint unsigned first = 0;
      longint unsigned last = 0;
      int bytes = 0;
      bit any = 0;
      foreach (beats[b])
        for (int k = 0; k < 32; k++)
          if (beats[b].strb[k]) begin
            if (!any) first = addr + 32 * b + k;
            last = addr + 32 * b + k;
            any = 1;
            bytes++;
          end
      if (!any) begin
        tb_error($sformatf("data write at %h with no strobe set", addr));
        return -1;
      end
      foreach (jobs[i]) begin
        ks_job job = jobs[i];
        if (job.accept && !job.completed && job.covers(first, int'(last - first + 1))) begin
          // a window job is decided at its completion, which checks its data then
          if (!job.model_done && job.window_replica < 0 ||
              job.model_done && !(ks_job_field(job.model, KS_JF_STATUS) inside {ST_CORRECTED, ST_CORRECTED_SINGLE}))
            tb_error($sformatf("%s: data written at %h, but the model has not corrected the job",
                               job.name(), addr));
          job.written_bytes += bytes;
          job.outstanding_writes++;
          hit("data burst");
          if (((addr & 'hFFF) + 32 * (len + 1)) == 4096 && len < 15) hit("data burst cut at 4 KiB");
          return i;
        end
      end
      tb_error($sformatf("data write at %h (%0d beats) outside every destination", addr, len + 1));
      return -1;
    end
  endfunction

  function void next_entry();
    cq_tail++;
    if (cq_tail == cq_size) begin
      cq_tail = 0;
      cq_phase ^= 1;
      hit("completion ring wrap");
    end
  endfunction

  // every failed entry written again ends the halt
  function void posting_resumed();
    halt_cycle = 0;
    retry_open = 0;
    ring_moved = 0;
  endfunction

  // OKAY and EXOKAY count as success
  function bit response_failed(int resp);
    return resp == RESP_SLVERR || resp == RESP_DECERR;
  endfunction

  function void on_write_ack(int id, int bytes, int resp, int job_index);
    if (id == AXI_COMPLETION) begin
      if (posted_index.size() == 0) begin
        tb_error("completion write response with no completion write");
        return;
      end
      if (response_failed(resp)) begin
        failed_index.push_back(posted_index.pop_front());
        failed_entry.push_back(posted_entry.pop_front());
        if (halt_cycle == 0) halt_cycle = cycle;
        hit("completion write failed");
        return;
      end
      void'(posted_index.pop_front());
      void'(posted_entry.pop_front());
      if (irq_completion_enabled) begin
        irq_armed_cycle = cycle;
        irq_deadline = cycle + 16;
      end
      return;
    end
    if (job_index < 0) return;
    begin
      ks_job job = jobs[job_index];
      job.outstanding_writes--;
      job.acked_bytes += bytes;
      job.last_ack_cycle = cycle;
      if (response_failed(resp) && !job.host_error) begin
        job.host_error = 1;
        void'(ks_job_host_error(job.model));
        hit("data write error");
      end
    end
  endfunction

  function void tick(bit irq);
    if (irq) irq_high_cycle = cycle;
    if (irq_deadline != 0 && cycle >= irq_deadline) begin
      if (irq_high_cycle < irq_armed_cycle) tb_error("no interrupt after a completion write response");
      irq_deadline = 0;
    end
  endfunction

  function void compare(ks_job job, string field, int seen, int expected);
    if (seen != expected)
      tb_error($sformatf("%s: completion %s %0d (%h), model %0d (%h)", job.name(), field, seen,
                         seen, expected, expected));
  endfunction

  function void check_entry(bit [255:0] entry, longint unsigned aw_cycle);
    int tag = entry[15:0];
    int status = entry[23:16];
    int phase = entry[31:24];
    int cause = entry[39:32];
    int passes = entry[47:40];
    int iterations = entry[55:48];
    int excluded = entry[63:56];
    int sweight_a = entry[79:64];
    int sweight_b = entry[95:80];
    int flags = entry[111:96];
    int zcount_a = entry[127:112];
    int zcount_b = entry[143:128];
    ks_job job;

    completions++;
    if (phase != cq_phase) tb_error($sformatf("completion entry %0d phase byte %h, expected %0d", cq_tail, phase, cq_phase));
    if (entry[255:144] != 0) tb_error($sformatf("completion entry %0d reserved bytes not zero", cq_tail));
    hit($sformatf("status %0d", status));

    if (status == ST_REJECTED) begin
      if (rejects.size() == 0) begin
        tb_error($sformatf("rejection of tag %0d cause %0d, none expected", tag, cause));
        return;
      end
      job = rejects.pop_front();
      compare(job, "tag", tag, job.tag & 'hFFFF);
      compare(job, "cause", cause, job.cause);
      compare(job, "passes", passes, 0);
      compare(job, "iterations", iterations, 0);
      compare(job, "excluded", excluded, 0);
      compare(job, "sweight_a", sweight_a, 0);
      compare(job, "sweight_b", sweight_b, 0);
      compare(job, "flags", flags, 0);
      compare(job, "zcount_a", zcount_a, 0);
      compare(job, "zcount_b", zcount_b, 0);
      job.completed = 1;
      job.complete_cycle = cycle;
      rejected++;
      return;
    end

    if (!active.exists(tag)) begin
      tb_error($sformatf("completion for tag %0d, which has no job in flight (status %0d)", tag, status));
      return;
    end
    job = active[tag];
    active.delete(tag);

    if (!job.model_done && job.window_replica >= 0) begin
      if (judge == null) tb_error($sformatf("%s: packet end in the expiry window with no judge", job.name()));
      else judge.settle(job, entry);
    end

    // replicas never sensed because their dies were blocked settle with the completion
    if (!job.model_done) flash.settle_unsensed(job);
    job.completed = 1;
    job.complete_cycle = cycle;
    if (!job.model_done) begin
      tb_error($sformatf("%s: completed with status %0d after %0d passes, the model has evaluated %0d and is not done",
                         job.name(), status, passes, job.passes_evaluated));
      return;
    end

    begin
      int expected_status = ks_job_field(job.model, KS_JF_STATUS);
      int model_flags = ks_job_field(job.model, KS_JF_FLAGS);
      int outcome_mask = FL_TIMEOUT_A | FL_TIMEOUT_B | FL_PACKET_A | FL_PACKET_B |
                         FL_SENSE_FAIL_A | FL_SENSE_FAIL_B | FL_BLOCKED_A | FL_BLOCKED_B;
      compare(job, "status", status, expected_status);
      compare(job, "cause", cause, 0);
      compare(job, "passes", passes, ks_job_field(job.model, KS_JF_PASSES));
      compare(job, "iterations", iterations, ks_job_field(job.model, KS_JF_ITERATIONS));
      compare(job, "excluded", excluded, ks_job_field(job.model, KS_JF_EXCLUDED));
      compare(job, "sweight_a", sweight_a, ks_job_field(job.model, KS_JF_SYNDROME_A));
      compare(job, "sweight_b", sweight_b, ks_job_field(job.model, KS_JF_SYNDROME_B));
      compare(job, "flags", flags & ~FL_CALIBRATED, model_flags);
      cal.on_completion(job, flags);
      compare(job, "zcount_a", zcount_a, ks_job_field(job.model, KS_JF_ZERO_A));
      compare(job, "zcount_b", zcount_b, ks_job_field(job.model, KS_JF_ZERO_B));
      if ((model_flags & outcome_mask) != job.outcome_flags)
        tb_error($sformatf("%s: model flags %h and injected outcomes %h disagree", job.name(),
                           model_flags, job.outcome_flags));
      if (flags & FL_CRC_FAIL) hit("crc failure flagged");
      if (excluded != 0) hit($sformatf("excluded %0d", excluded));

      if (expected_status inside {ST_CORRECTED, ST_CORRECTED_SINGLE}) begin
        if (job.outstanding_writes != 0 || job.acked_bytes != job.data_bytes)
          tb_error($sformatf("%s: completion with %0d data writes open and %0d of %0d bytes acknowledged",
                             job.name(), job.outstanding_writes, job.acked_bytes, job.data_bytes));
        else if (job.last_ack_cycle >= aw_cycle)
          tb_error($sformatf("%s: completion address at %0d, last data response at %0d", job.name(),
                             aw_cycle, job.last_ack_cycle));
        check_data(job);
      end else if (expected_status != ST_HOST_ERROR && job.written_bytes != 0) begin
        tb_error($sformatf("%s: status %0d but %0d data bytes were written", job.name(),
                           expected_status, job.written_bytes));
      end
    end
  endfunction

  function void check_data(ks_job job);
    int wrong = 0;
    for (int i = 0; i < job.data_bytes; i++) begin
      int expected = ks_job_dma_byte(job.model, i);
      int seen = mem.read_byte(job.dest + i);
      if (seen != expected) begin
        if (wrong < 4)
          tb_error($sformatf("%s: data byte %0d is %h, model %h", job.name(), i, seen, expected));
        wrong++;
      end
    end
    if (wrong > 4) tb_error($sformatf("%s: %0d data bytes differ", job.name(), wrong));
    hit("data compared with the model");
  endfunction

  function void on_reap(int index, bit [255:0] entry);
    reaped_entries++;
    if (!written.exists(index)) begin
      tb_error($sformatf("firmware reaped entry %0d, which the block never wrote", index));
      return;
    end
    if (written[index] != entry) tb_error($sformatf("ring entry %0d changed after it was written", index));
    written.delete(index);
  endfunction

  function void final_check();
    foreach (active[tag])
      tb_error($sformatf("%s: no completion (passes evaluated %0d, model done %0d)",
                         active[tag].name(), active[tag].passes_evaluated, active[tag].model_done));
    foreach (rejects[i])
      tb_error($sformatf("%s: expected rejection cause %0d never posted", rejects[i].name(), rejects[i].cause));
    if (written.num() != 0) tb_error($sformatf("%0d completion entries never reaped", written.num()));
  endfunction

  function void report();
    foreach (covered[name]) $display("cover %s: %0d", name, covered[name]);
  endfunction
endclass
