// dispatcher side: schedule copy, columns, start
bit start_with_load = 1'b0;

// Posterior writes that the model's decode made: the degrees of the layers it processed, in
// schedule order, up to its stop. A write of the next layer that commits at the stop adds one.
int commits_expected[2];

task automatic fill_buffer(input bit buffer, input frame_t frame);
  int degree[$];
  degree.push_back(0);
  for (int i = 0; i < frame.count; i++) begin
    int unsigned word;
    word = ks_code_image_word(frame.slot, KS_IMG_SCHEDULE + i);
    degree[$]++;
    if (word[23] && i + 1 < frame.count) degree.push_back(0);
    sched_valid <= 1'b1;
    sched_buffer <= buffer;
    sched_addr <= CIRC_W'(i);
    sched_entry <= '{
        last: word[23],
        row: row_t'(word[19:16]),
        column: column_t'(word[15:8]),
        shift: shift_t'(word[7:0])
    };
    @(posedge i_clk);
  end
  sched_valid <= 1'b0;
  check(degree.size() == frame.mb, $sformatf(
        "frame %0d: %0d layers in the schedule, code has %0d", frame.handle, degree.size(), frame.mb));
  commits_expected[buffer] = 0;
  for (int l = 0; l < frame.layers; l++) commits_expected[buffer] += degree[l%degree.size()];
  for (int c = 0; c < frame.nb; c++) begin
    logic [LANES-1:0][LLR_W-1:0] llr;
    for (int k = 0; k < LANES; k++) begin
      llr[k] = k < frame.z ? LLR_W'(ks_frame_llr(frame.handle, c * frame.z + k)) : '0;
    end
    load_valid <= 1'b1;
    load_buffer <= buffer;
    load_column <= column_t'(c);
    load_llr <= llr;
    if (start_with_load && c == frame.nb - 1) offer_start(buffer, frame);
    @(posedge i_clk);
  end
  load_valid <= 1'b0;
endtask

task automatic offer_start(input bit buffer, input frame_t frame);
  start_valid <= 1'b1;
  start.buffer <= buffer;
  start.budget <= iter_t'(frame.budget);
  start.params <= '{
      valid: 1'b1,
      z256: frame.z == 256,
      mb: (ROW_W + 1)'(frame.mb),
      nb: COL_W'(frame.nb),
      circulants: (CIRC_W + 1)'(frame.count)
  };
endtask

// with start_with_load set, the start was offered in the cycle of the last load column
task automatic start_buffer(input bit buffer, input frame_t frame);
  if (start_with_load) begin
    while (!start_ready) @(posedge i_clk);
  end else begin
    offer_start(buffer, frame);
    do @(posedge i_clk); while (!start_ready);
  end
  start_valid <= 1'b0;
  start_cycle.push_back(cycle);
endtask

task automatic dispatch();
  while (jobs.size() != 0) begin
    frame_t frame;
    bit     buffer;
    while (buffer_busy[0] && buffer_busy[1]) @(posedge i_clk);
    buffer = buffer_busy[0];
    frame = jobs.pop_front();
    buffer_busy[buffer] = 1'b1;
    buffer_frame[buffer] = frame;
    fill_buffer(buffer, frame);
    start_buffer(buffer, frame);
  end
endtask

// Commits into each buffer, at the spine (rotation state) and at every slice (posterior), from
// the start of the buffer's decode. A squash that fails at the stop shows as one more.
int spine_commits[2];
int slice_commits[2][ks_dec_pkg::SLICES];

always @(posedge i_clk) begin
  if (!i_rst_n) begin
    spine_commits = '{default: 0};
    slice_commits = '{default: '{default: 0}};
  end else begin
    for (int b = 0; b < 2; b++) begin
      if (start_valid && start_ready && start.buffer == (b != 0)) begin
        spine_commits[b] = 0;
        slice_commits[b] = '{default: 0};
      end
      if (dut.current == (b != 0)) begin
        spine_commits[b] += int'(dut.u_spine.commit_valid);
        for (int s = 0; s < ks_dec_pkg::SLICES; s++) slice_commits[b][s] += int'(dut.commit_valid[s]);
      end
    end
  end
end

task automatic check_commits(input bit buffer, input frame_t frame);
  check(spine_commits[buffer] == commits_expected[buffer], $sformatf(
        "frame %0d: %0d commits at the spine, model processed %0d writes",
        frame.handle,
        spine_commits[buffer],
        commits_expected[buffer]
        ));
  for (int s = 0; s < ks_dec_pkg::SLICES; s++) begin
    check(slice_commits[buffer][s] == commits_expected[buffer], $sformatf(
          "frame %0d: %0d commits at slice %0d, model processed %0d writes",
          frame.handle,
          slice_commits[buffer][s],
          s,
          commits_expected[buffer]
          ));
  end
endtask

// writeback side: done, unload and compare, release
typedef struct {
  frame_t frame;
  int     column;
} unload_t;

unload_t expected_unloads[$];

always @(posedge i_clk) begin
  if (unload_data_valid) begin
    if (expected_unloads.size() == 0) begin
      check(0, "unload data without a request");
    end else begin
      unload_t expect_item;
      int      mismatches;
      expect_item = expected_unloads.pop_front();
      mismatches  = 0;
      for (int k = 0; k < LANES; k++) begin
        logic bit_expected;
        if (k < expect_item.frame.z) begin
          int n;
          int unsigned word;
          n = expect_item.column * expect_item.frame.z + k;
          word = ks_dec_word(expect_item.frame.handle, n / 32);
          bit_expected = word[n%32];
        end else begin
          bit_expected = 1'b0;
        end
        if (unload_data[k] !== bit_expected) mismatches++;
      end
      check(mismatches == 0, $sformatf(
            "frame %0d column %0d: %0d decoded bits differ",
            expect_item.frame.handle,
            expect_item.column,
            mismatches
            ));
    end
  end
end

task automatic writeback(input int frames);
  for (int f = 0; f < frames; f++) begin
    frame_t frame;
    bit     buffer;
    done_ready <= 1'b0;
    repeat ($urandom_range(3)) @(posedge i_clk);
    done_ready <= 1'b1;
    do @(posedge i_clk); while (!done_valid);
    done_ready <= 1'b0;
    done_cycle.push_back(cycle);
    buffer = done.buffer;
    frame  = buffer_frame[buffer];
    check(buffer_busy[buffer], "done for a buffer that was not started");
    check(done.converged == frame.converged[0], $sformatf(
          "frame %0d converged %0d, model %0d", frame.handle, done.converged, frame.converged));
    check(int'(done.iterations) == frame.iterations, $sformatf(
          "frame %0d took %0d iterations, model %0d",
          frame.handle,
          done.iterations,
          frame.iterations
          ));
    for (int c = 0; c < frame.nb; c++) begin
      unload_valid  <= 1'b1;
      unload_buffer <= buffer;
      unload_column <= column_t'(c);
      expected_unloads.push_back('{frame: frame, column: c});
      @(posedge i_clk);
    end
    unload_valid <= 1'b0;
    while (expected_unloads.size() != 0) @(posedge i_clk);
    check_commits(buffer, frame);
    release_valid  <= 1'b1;
    release_buffer <= buffer;
    @(posedge i_clk);
    release_valid <= 1'b0;
    buffer_busy[buffer] = 1'b0;
    void'(ks_frame_free(frame.handle));
    frames_done++;
  end
endtask
