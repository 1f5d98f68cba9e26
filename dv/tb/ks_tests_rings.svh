class ks_ring_tests extends ks_backpressure_tests;
  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1;
    case (name)
      "cq_error": cq_error();
      "ring_config": ring_config();
      default: super.run_more(name, found);
    endcase
  endtask

  // reset, codes and rings of the given sizes, with the reaper running
  task ring_bring_up(int sq_log, int cq_log);
    env.reset(10);
    fw.check_reset_values();
    fw.model_defaults();
    void'(ks_code_make_test(2, KS_TEST_SMALL, 1));
    fw.load_code(1, 2);
    fw.setup_rings(env.sq_base, sq_log, env.cq_base, cq_log);
    fork
      fw.reaper();
    join_none
  endtask

  task expect_irq(bit level, string what);
    repeat (3) @(posedge env.vif.clk);
    if (env.vif.irq !== level) tb_error($sformatf("o_irq %b %s", env.vif.irq, what));
  endtask

  function bit data_acked(ks_job jobs[$]);
    foreach (jobs[i]) if (!jobs[i].model_done || jobs[i].acked_bytes != jobs[i].data_bytes) return 0;
    return 1;
  endfunction

  // Completion writes fail from the last entry of the first lap of a ring of 8 on, with their
  // responses held 1,500 cycles, so that every completion posted before the halt fails and the
  // first keeps the phase of the lap before the wrap. Posting must halt until HALT_CLEAR bit 1,
  // which writes the failed entries again in order, each with its own index and phase, before
  // the completions held by the halt.
  task cq_error();
    ks_job jobs[$];
    ks_job reused;
    bit [31:0] value;
    longint unsigned start;
    int failed;
    ring_bring_up(5, 3);
    for (int i = 0; i < fw.cq_size - 1; i++) jobs.push_back(env.new_job(i + 1, 1));
    fw.submit(jobs);
    env.wait_done();
    if (sb.cq_tail != fw.cq_size - 1) tb_error($sformatf("first lap ended at entry %0d", sb.cq_tail));

    // error lines over the wrap, interrupts masked
    fw.stop_reaper();
    fw.irq_enable = 0;
    fw.write_ok(R_IRQ_ENABLE, 0);
    sb.irq_completion_enabled = 0;
    for (int i = 0; i < 3; i++) mem.write_error[(env.cq_base >> 5) + (sb.cq_tail + i) % fw.cq_size] = 1;
    mem.completion_delay = 1500;
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(env.new_job(i + 20, 1));
    fw.submit(jobs);
    start = cycle;
    do fw.read_ok(R_STATUS, value); while (!value[1] && cycle - start < 60000);
    if (!value[1]) tb_error($sformatf("STATUS %h, CQ_HALTED not set after a failed completion write", value));
    $display("[%0d] completion posting halted, %0d entries failed", cycle, sb.failed_index.size());

    // the tag of the first failed entry is free again, and a new job on it is accepted
    if (sb.failed_index.size() == 0) tb_error("no failed completion write seen at the halt");
    else begin
      reused = env.new_job(sb.failed_entry[0][15:0], 1);
      jobs.push_back(reused);
      fw.submit_one(reused);
    end

    // the other jobs write their data, and their completions wait for the halt to end
    start = cycle;
    while (!data_acked(jobs) && cycle - start < 60000) @(posedge env.vif.clk);
    if (!data_acked(jobs)) tb_error("data of the jobs behind the halt not written");
    repeat (2 * mem.completion_delay) @(posedge env.vif.clk);
    failed = sb.failed_index.size();
    fw.expect_reg(R_SQ_HEAD, fw.sq_tail, "SQ_HEAD behind the halt");
    fw.expect_reg(R_JOBS_ACCEPTED, sb.accepted, "JOBS_ACCEPTED with the tag of a failed entry reused");
    fw.expect_reg(R_JOBS_REJECTED, sb.rejected, "JOBS_REJECTED with the tag of a failed entry reused");
    fw.expect_reg(R_JOBS_COMPLETED, sb.completions - failed, "JOBS_COMPLETED with failed completion writes");
    fw.read_ok(R_STATUS, value);
    if (!value[1]) tb_error($sformatf("STATUS %h, CQ_HALTED cleared without HALT_CLEAR", value));

    // the error interrupt follows its enable and clears by a write of one
    fw.read_ok(R_IRQ_STATUS, value);
    if (!value[2]) tb_error($sformatf("IRQ_STATUS %h, COMPLETION_ERROR not set", value));
    expect_irq(0, "with IRQ_ENABLE 0 and COMPLETION_ERROR set");
    fw.write_ok(R_IRQ_ENABLE, IRQ_COMPLETION_ERROR);
    expect_irq(1, "with COMPLETION_ERROR set and enabled");
    fw.write_ok(R_IRQ_STATUS, IRQ_COMPLETION_ERROR);
    expect_irq(0, "after COMPLETION_ERROR was cleared");
    fw.read_ok(R_IRQ_STATUS, value);
    if (value[2]) tb_error($sformatf("IRQ_STATUS %h after COMPLETION_ERROR was cleared", value));
    fw.read_ok(R_STATUS, value);
    if (!value[1]) tb_error($sformatf("STATUS %h, CQ_HALTED cleared with the interrupt", value));
    fw.write_ok(R_IRQ_STATUS, '1);

    // failed entries first, then the held completions
    mem.write_error.delete();
    mem.completion_delay = 0;
    fw.irq_enable = IRQ_COMPLETION | IRQ_FETCH_ERROR | IRQ_COMPLETION_ERROR;
    fw.write_ok(R_IRQ_ENABLE, fw.irq_enable);
    sb.irq_completion_enabled = 1;
    sb.retry_open = 1;
    fw.write_ok(R_HALT_CLEAR, 2);
    fork
      fw.reaper();
    join_none
    env.wait_done();
    while (sb.posted_index.size() != 0) @(posedge env.vif.clk);
    if (sb.failed_index.size() != 0) tb_error($sformatf("%0d failed entries never written again", sb.failed_index.size()));
    fw.read_ok(R_STATUS, value);
    if (value[1]) tb_error($sformatf("STATUS %h, CQ_HALTED still set after HALT_CLEAR", value));
    $display("cq_error: %0d failed entries written again", failed);
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    if (failed > 1) sb.hit("failed completions over the ring wrap");
    require({"completion write failed", "failed completion written again"});
    env.check_counters();
  endtask

  task expect_refused(bit [15:0] addr, bit [31:0] data, string what);
    int resp;
    fw.write(addr, data, resp);
    if (resp != RESP_SLVERR) tb_error($sformatf("%s written with its ring enabled: response %0d", what, resp));
  endtask

  task expect_size(bit [15:0] addr, bit [31:0] data, int stored, string what);
    fw.write_ok(addr, data);
    fw.expect_reg(addr, stored, $sformatf("%s written as %0d", what, data));
  endtask

  // Both rings hold 2 entries, so the completion ring is full after every entry and wraps every
  // second one. Ring registers refuse writes while their ring is enabled and change nothing, sizes
  // are clamped to 1 to 12, and a write of a ring's size or base restarts its index and the phase.
  task ring_config();
    ks_job jobs[$];
    longint unsigned sq_base = env.sq_base + 'h8_0000;
    longint unsigned cq_base = env.cq_base + 'h8_0000;
    ring_bring_up(1, 1);
    for (int i = 0; i < 7; i++) jobs.push_back(env.new_job(i + 1, 1));
    fw.submit(jobs);
    env.wait_done();
    if (sb.hits("completion ring wrap") != 3) tb_error($sformatf("%0d completion ring wraps", sb.hits("completion ring wrap")));
    fw.stop_reaper();
    fw.expect_reg(R_CQ_TAIL, 1, "CQ_TAIL after 7 completions");
    fw.expect_reg(R_CQ_PHASE, 0, "CQ_PHASE after 7 completions");
    fw.expect_reg(R_SQ_HEAD, 1, "SQ_HEAD after 7 descriptors");

    // both rings enabled
    expect_refused(R_SQ_BASE_LO, 'h40, "SQ_BASE_LO");
    expect_refused(R_SQ_BASE_HI, 5, "SQ_BASE_HI");
    expect_refused(R_SQ_SIZE, 4, "SQ_SIZE");
    expect_refused(R_CQ_BASE_LO, 'h20, "CQ_BASE_LO");
    expect_refused(R_CQ_BASE_HI, 5, "CQ_BASE_HI");
    expect_refused(R_CQ_SIZE, 4, "CQ_SIZE");
    fw.expect_reg(R_SQ_BASE_LO, env.sq_base[31:0], "SQ_BASE_LO after refused writes");
    fw.expect_reg(R_SQ_BASE_HI, env.sq_base[63:32], "SQ_BASE_HI after refused writes");
    fw.expect_reg(R_SQ_SIZE, 1, "SQ_SIZE after refused writes");
    fw.expect_reg(R_CQ_BASE_LO, env.cq_base[31:0], "CQ_BASE_LO after refused writes");
    fw.expect_reg(R_CQ_BASE_HI, env.cq_base[63:32], "CQ_BASE_HI after refused writes");
    fw.expect_reg(R_CQ_SIZE, 1, "CQ_SIZE after refused writes");
    fw.expect_reg(R_CQ_TAIL, 1, "CQ_TAIL after refused writes");
    fw.expect_reg(R_CQ_PHASE, 0, "CQ_PHASE after refused writes");
    fw.expect_reg(R_SQ_HEAD, 1, "SQ_HEAD after refused writes");

    // completion ring disabled alone
    fw.write_ok(R_CTRL, 1);
    expect_refused(R_SQ_SIZE, 4, "SQ_SIZE");
    expect_size(R_CQ_SIZE, 0, 1, "CQ_SIZE");
    fw.expect_reg(R_CQ_TAIL, 0, "CQ_TAIL after a CQ_SIZE write");
    fw.expect_reg(R_CQ_PHASE, 1, "CQ_PHASE after a CQ_SIZE write");
    expect_size(R_CQ_SIZE, 13, 12, "CQ_SIZE");
    expect_size(R_CQ_SIZE, 15, 12, "CQ_SIZE");
    expect_size(R_CQ_SIZE, 12, 12, "CQ_SIZE");
    fw.expect_reg(R_SQ_HEAD, 1, "SQ_HEAD after completion ring writes");

    // submission ring disabled alone
    fw.write_ok(R_CTRL, 2);
    expect_refused(R_CQ_SIZE, 4, "CQ_SIZE");
    expect_size(R_SQ_SIZE, 0, 1, "SQ_SIZE");
    fw.expect_reg(R_SQ_HEAD, 0, "SQ_HEAD after an SQ_SIZE write");
    expect_size(R_SQ_SIZE, 13, 12, "SQ_SIZE");
    expect_size(R_SQ_SIZE, 15, 12, "SQ_SIZE");
    fw.expect_reg(R_CQ_SIZE, 12, "CQ_SIZE after submission ring writes");

    // new bases, the firmware's own indices back at 0
    fw.write_ok(R_CTRL, 0);
    fw.write_ok(R_SQ_TAIL, 0);
    fw.write_ok(R_CQ_HEAD, 0);
    sb.cq_head_written = 0;
    fw.setup_rings(sq_base, 1, cq_base, 1);
    fork
      fw.reaper();
    join_none
    jobs.delete();
    for (int i = 0; i < 6; i++) jobs.push_back(env.new_job(i + 1, 1));
    fw.submit(jobs);
    env.wait_done();
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    if (sb.hits("completion ring wrap") != 6) tb_error($sformatf("%0d completion ring wraps", sb.hits("completion ring wrap")));
    require({"status 0", "completion ring wrap"});
    env.check_counters();
  endtask
endclass
