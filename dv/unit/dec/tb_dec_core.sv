module tb_dec_core;
  import ks_pkg::*;

  // reference model
  `include "dv/model/ks_model_dpi.svh"

  localparam int KS_IMG_PARAM = 'h000;
  localparam int KS_IMG_COUNT = 'h001;
  localparam int KS_IMG_COLUMN_VIEW = 'h400;
  localparam int KS_IMG_SCHEDULE = 'h800;
  localparam int KS_P_Z = 1;
  localparam int KS_P_MB = 2;
  localparam int KS_P_NB = 3;
  localparam int KS_P_E = 4;
  localparam int KS_TEST_SMALL = 0;
  localparam int KS_TEST_TRIPLE_LAYER = 1;
  localparam int KS_TEST_MB2 = 2;
  localparam int KS_TEST_MIXED_DEGREE = 3;
  localparam int KS_TEST_COL_DEGREE16 = 4;
  localparam int KS_TEST_RANDOM = 5;
  localparam int KS_TEST_OVERLAP = 7;
  localparam int KS_TEST_Z256 = 'h100;
  localparam int KS_TEST_ADVERSE = 'h200;
  localparam int KS_CH_AWGN = 0;

  localparam string NAME = "tb_dec_core";
  localparam int SLOT_DEFAULT = 0;
  localparam int SLOT_TEST = 1;
  localparam int SLOT_OTHER = 2;
  localparam int SLOT_THIRD = 3;
  localparam int WEIGHT_FULL = 3;
  localparam int CYCLE_TARGET = 5200;
  localparam int CYCLE_FRAMES = 4;
`ifdef VERILATOR
  localparam int FRAMES_PER_CASE = 6;
`else
  localparam int FRAMES_PER_CASE = 4;
`endif

  typedef struct {
    int slot;
    int handle;
    int budget;
    int z;
    int mb;
    int nb;
    int count;
    int converged;
    int iterations;
    int layers;
  } frame_t;

  `include "dec_dut.svh"

  int errors = 0;
  longint cycle = 0;
  longint watchdog_limit = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
    end
  end

  // stops of a decode while a read fed from the write phase is still in the read pipeline
  int stops_with_forwards = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && dut.u_spine.finish) begin
      bit in_flight;
      in_flight = dut.u_spine.issue_valid && dut.u_spine.issue_edge.forward != ks_dec_pkg::FORWARD_NONE;
      for (int s = 2; s <= 8; s++) begin
        in_flight |= dut.u_spine.stage_valid_r[s] && dut.u_spine.stage_edge_r[s].forward != ks_dec_pkg::FORWARD_NONE;
      end
      if (in_flight) stops_with_forwards++;
    end
  end

  // reads forwarded from each stage of the write phase
  int forwards[2:6] = '{default: 0};

  always @(posedge i_clk) begin
    if (i_rst_n && dut.u_spine.issue_valid && dut.u_spine.issue_edge.forward != ks_dec_pkg::FORWARD_NONE) begin
      forwards[int'(dut.u_spine.issue_edge.forward)]++;
    end
  end

  // frames of the running case, in start order
  frame_t jobs        [$];
  frame_t buffer_frame[2];
  bit     buffer_busy [2];
  int     frames_done;
  longint start_cycle [$];
  longint done_cycle  [$];

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s: %s", NAME, what);
    end
  endfunction

  // Buffer states free and loading, followed from the port events of the core's buffer table.
  // A started buffer is only checked to have left both, since the decode start is internal.
  typedef enum int {
    FILL_FREE,
    FILL_LOADING,
    FILL_STARTED
  } fill_e;

  fill_e fill[2] = '{FILL_FREE, FILL_FREE};

  // The core registers its request inputs, so a port event reaches the buffer table one cycle
  // after it is sampled.
  logic start_seen = 1'b0;
  logic start_seen_buffer;
  logic release_seen = 1'b0;
  logic release_seen_buffer;
  logic fill_seen[2] = '{1'b0, 1'b0};

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill = '{FILL_FREE, FILL_FREE};
      start_seen = 1'b0;
      release_seen = 1'b0;
      fill_seen = '{1'b0, 1'b0};
    end else begin
      for (int b = 0; b < 2; b++) begin
        buffer_state_e state;
        state = dut.u_spine.state_r[b];
        case (fill[b])
          FILL_FREE: check(state == BUFFER_FREE, $sformatf("buffer %0d not free", b));
          FILL_LOADING: check(state == BUFFER_LOADING, $sformatf("buffer %0d not loading", b));
          default:
          check(state != BUFFER_FREE && state != BUFFER_LOADING, $sformatf(
                "buffer %0d free or loading after its start", b));
        endcase
        if (start_seen && start_seen_buffer == (b != 0)) begin
          fill[b] = FILL_STARTED;
        end else if (release_seen && release_seen_buffer == (b != 0)) begin
          fill[b] = FILL_FREE;
        end else if (fill[b] == FILL_FREE && fill_seen[b]) begin
          fill[b] = FILL_LOADING;
        end
      end
      start_seen = start_valid && start_ready;
      start_seen_buffer = start.buffer;
      release_seen = release_valid;
      release_seen_buffer = release_buffer;
      for (int b = 0; b < 2; b++) begin
        fill_seen[b] = (load_valid && load_buffer == (b != 0))
            || (sched_valid && sched_buffer == (b != 0));
      end
    end
  end

  function automatic frame_t new_frame(int slot, int unsigned seed, int snr_mdb, int budget);
    int handle;
    handle = ks_frame_new(slot, KS_CH_AWGN, snr_mdb, seed);
    void'(ks_frame_merge(handle, 0, WEIGHT_FULL, 0, WEIGHT_FULL));
    return decode_frame(slot, handle, budget);
  endfunction

  function automatic frame_t decode_frame(int slot, int handle, int budget);
    frame_t frame;
    frame.slot = slot;
    frame.z = ks_code_param(slot, KS_P_Z);
    frame.mb = ks_code_param(slot, KS_P_MB);
    frame.nb = ks_code_param(slot, KS_P_NB);
    frame.count = ks_code_param(slot, KS_P_E);
    frame.budget = budget;
    frame.handle = handle;
    frame.converged = ks_decode(slot, handle, budget);
    frame.layers = ks_dec_layers(handle);
    frame.iterations = ks_dec_iterations(handle);
    return frame;
  endfunction

  // channel LLRs of the all-zero codeword with some bits flipped, for codes without an encoder
  function automatic frame_t zero_word_frame(int slot, int unsigned seed, int budget);
    int handle;
    handle = ks_frame_new_data(slot, seed);
    for (int n = 0; n < ks_code_param(slot, KS_P_NB) * ks_code_param(slot, KS_P_Z); n++) begin
      void'(ks_frame_set_llr(
            handle, n, $urandom_range(99) < 10 ? -$urandom_range(30, 1) : $urandom_range(40, 1)));
    end
    return decode_frame(slot, handle, budget);
  endfunction

  // Layers of 64 and of 4 columns alternate, and no short layer shares a column with the long
  // layer before it, so only the write-phase hand-off rule keeps the short layer back.
  task automatic long_short_code(input int slot);
    localparam int MB = 4;
    localparam int NB = 72;
    int shift [MB][NB];
    int entry;
    for (int r = 0; r < MB; r++) begin
      for (int c = 0; c < NB; c++) begin
        bit used;
        used = (r % 2 == 0) ? c < 64 : (c >= 64 + 4 * (r / 2) && c < 68 + 4 * (r / 2));
        shift[r][c] = used ? $urandom_range(127) : -1;
      end
    end
    void'(ks_code_clear(slot));
    void'(ks_code_image_set(slot, KS_IMG_PARAM, (MB << 8) | (NB << 16)));
    entry = 0;
    for (int c = 0; c < NB; c++) begin
      int last_row;
      for (int r = 0; r < MB; r++) if (shift[r][c] >= 0) last_row = r;
      for (int r = 0; r < MB; r++) begin
        if (shift[r][c] >= 0) begin
          void'(ks_code_image_set(
              slot, KS_IMG_COLUMN_VIEW + entry, shift[r][c] | (r << 8) | ((r == last_row) << 15)
          ));
          entry++;
        end
      end
    end
    void'(ks_code_image_set(slot, KS_IMG_COUNT, entry));
    entry = 0;
    for (int r = 0; r < MB; r++) begin
      int last_column;
      for (int c = 0; c < NB; c++) if (shift[r][c] >= 0) last_column = c;
      for (int c = 0; c < NB; c++) begin
        if (shift[r][c] >= 0) begin
          void'(ks_code_image_set(
              slot,
              KS_IMG_SCHEDULE + entry,
              shift[r][c] | (c << 8) | (r << 16) | ((c == last_column) << 23)
          ));
          entry++;
        end
      end
    end
    check(ks_code_commit(slot) == 0, "model refused the code of long and short layers");
  endtask

  `include "dec_tasks.svh"

  task automatic run_case(input string label, input longint limit);
    int frames;
    frames = jobs.size();
    frames_done = 0;
    start_cycle.delete();
    done_cycle.delete();
    watchdog_limit = cycle + limit;
    fork
      dispatch();
      writeback(frames);
    join
    watchdog_limit = 0;
    $display("%s: %s, %0d frames in %0d cycles", NAME, label, frames,
             done_cycle[$] - start_cycle[0]);
  endtask

  task automatic random_frames(input int slot, input int frames, input int snr_low,
                               input int snr_high, input int budget_low, input int budget_high);
    for (int i = 0; i < frames; i++) begin
      jobs.push_back(new_frame(
                     slot,
                     $urandom(),
                     $urandom_range(
                         snr_high, snr_low
                     ),
                     $urandom_range(
                         budget_high, budget_low)
                     ));
    end
  endtask

  task automatic test_code(input string label, input int kind, input int seed);
    check(ks_code_make_test(SLOT_TEST, kind, seed) == 0, {label, ": model refused the code"});
    random_frames(SLOT_TEST, FRAMES_PER_CASE, 4000, 8000, 2, 12);
    run_case(label, 400000);
  endtask

  // A frame that converges in mid-iteration, with the next frame, of the same or another code,
  // already started in the other buffer.
  task automatic test_stop_then_loaded(input string label, input int slot, input int next_slot,
                                       input int snr_mdb);
    frame_t first;
    int unsigned seed;
    seed = 1000;
    do begin
      if (seed > 1400) $fatal(1, "%s: %s: no frame stops in mid-iteration", NAME, label);
      first = new_frame(slot, seed, snr_mdb, 20);
      if (!(first.converged != 0 && first.layers % first.mb != 0))
        void'(ks_frame_free(first.handle));
      seed++;
    end while (!(first.converged != 0 && first.layers % first.mb != 0));
    jobs.push_back(first);
    jobs.push_back(new_frame(next_slot, seed, snr_mdb, 20));
    run_case(label, 400000);
    check(start_cycle[1] < done_cycle[0], {
          label, ": second frame was not started before the first stopped"});
  endtask

  // reset in the middle of a decode, with the other buffer being filled, then traffic from the
  // first cycle after reset
  task automatic test_reset();
    jobs.push_back(new_frame(SLOT_DEFAULT, 3000, 2000, 20));
    jobs.push_back(new_frame(SLOT_DEFAULT, 3001, 2000, 20));
    frames_done = 0;
    watchdog_limit = cycle + 100000;
    fork
      begin
        fork
          dispatch();
          writeback(2);
        join
      end
      repeat (1500) @(posedge i_clk);
    join_any
    disable fork;
    check(frames_done == 0, "reset came after the first decode had ended");

    i_rst_n <= 1'b0;
    load_valid <= 1'b0;
    sched_valid <= 1'b0;
    start_valid <= 1'b0;
    done_ready <= 1'b1;
    unload_valid <= 1'b0;
    release_valid <= 1'b0;
    repeat (3) begin
      @(posedge i_clk);
      check(!start_ready && !done_valid && !unload_data_valid, "a port is active in reset");
    end
    while (jobs.size() != 0) void'(ks_frame_free(jobs.pop_front().handle));
    for (int b = 0; b < 2; b++) begin
      if (buffer_busy[b]) void'(ks_frame_free(buffer_frame[b].handle));
      buffer_busy[b] = 1'b0;
    end
    expected_unloads.delete();
    i_rst_n <= 1'b1;

    random_frames(SLOT_DEFAULT, 2, 4000, 6000, 2, 20);
    run_case("after a reset in mid-decode", 400000);
  endtask

  // back to back decodes at exactly 8 iterations, below the threshold so most frames run the
  // whole budget
  task automatic measure_cycles(input string label, input int slot, input int snr_mdb,
                                output int per_codeword);
    int unsigned seed;
    seed = 2000;
    while (jobs.size() < CYCLE_FRAMES) begin
      frame_t frame;
      if (seed > 2000 + 50 * CYCLE_FRAMES)
        $fatal(1, "%s: %s: too few frames of 8 iterations", NAME, label);
      frame = new_frame(slot, seed, snr_mdb, 8);
      if (frame.iterations == 8 && frame.layers == 8 * frame.mb) jobs.push_back(frame);
      else void'(ks_frame_free(frame.handle));
      seed++;
    end
    run_case({label, ", back to back at 8 iterations"}, 400000);
    per_codeword = int'((done_cycle[$] - done_cycle[0]) / (CYCLE_FRAMES - 1));
    $display("%s: cycles per codeword at 8 iterations, %s: %0d", NAME, label, per_codeword);
  endtask

  task automatic measure_test_code(input string label, input int kind, input int seed);
    int per_codeword;
    check(ks_code_make_test(SLOT_TEST, kind, seed) == 0, {label, ": model refused the code"});
    measure_cycles(label, SLOT_TEST, -2000, per_codeword);
  endtask

  // frames of three adverse-order codes in random order, back to back
  task automatic test_mixed_codes();
    int slots[3];
    slots = '{SLOT_TEST, SLOT_OTHER, SLOT_THIRD};
    check(ks_code_make_test(SLOT_TEST, KS_TEST_OVERLAP | KS_TEST_ADVERSE, 21) == 0,
          "model refused the overlap code");
    check(ks_code_make_test(SLOT_OTHER, KS_TEST_MB2 | KS_TEST_ADVERSE | KS_TEST_Z256, 22) == 0,
          "model refused the mb 2 code");
    check(ks_code_make_test(SLOT_THIRD, KS_TEST_COL_DEGREE16 | KS_TEST_ADVERSE, 23) == 0,
          "model refused the column degree 16 code");
    for (int i = 0; i < 2 * FRAMES_PER_CASE; i++) begin
      jobs.push_back(
          new_frame(
          slots[$urandom_range(2)], $urandom(), $urandom_range(8000, 3000), $urandom_range(12, 2)));
    end
    run_case("adverse-order codes mixed, back to back", 800000);
  endtask

  initial begin
    int per_codeword;

    load_valid = 1'b0;
    sched_valid = 1'b0;
    start_valid = 1'b0;
    done_ready = 1'b0;
    unload_valid = 1'b0;
    release_valid = 1'b0;
    load_buffer = 1'b0;
    load_column = '0;
    load_llr = '0;
    sched_buffer = 1'b0;
    sched_addr = '0;
    sched_entry = '0;
    start = '0;
    unload_buffer = 1'b0;
    unload_column = '0;
    release_buffer = 1'b0;
    buffer_busy[0] = 1'b0;
    buffer_busy[1] = 1'b0;
    process::self().srandom(1);

    check(ks_code_load_default(SLOT_DEFAULT) == 0, "model refused the default code");

    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    random_frames(SLOT_DEFAULT, FRAMES_PER_CASE, 3000, 6000, 2, 20);
    run_case("default code", 800000);

    // start offered in the cycle of the last load column
    start_with_load = 1'b1;
    random_frames(SLOT_DEFAULT, FRAMES_PER_CASE, 3000, 6000, 2, 20);
    run_case("default code, start with the last load column", 800000);
    start_with_load = 1'b0;
    test_stop_then_loaded("stop in mid-iteration, then a loaded frame", SLOT_DEFAULT, SLOT_DEFAULT,
                          4500);
    test_code("z 128", KS_TEST_SMALL, 1);
    test_code("column in three consecutive layers", KS_TEST_TRIPLE_LAYER, 2);
    test_code("column in three consecutive layers, z 256", KS_TEST_TRIPLE_LAYER | KS_TEST_Z256, 3);
    test_code("mb 2", KS_TEST_MB2, 4);
    test_code("row degrees 4 and 64", KS_TEST_MIXED_DEGREE, 5);
    test_code("column degree 16", KS_TEST_COL_DEGREE16, 6);
    for (int seed = 7; seed < 10; seed++) test_code("random code", KS_TEST_RANDOM, seed);
    long_short_code(SLOT_TEST);
    for (int i = 0; i < FRAMES_PER_CASE; i++) begin
      jobs.push_back(zero_word_frame(SLOT_TEST, $urandom(), $urandom_range(12, 2)));
    end
    run_case("short layers after long ones", 400000);

    test_code("adverse order, overlapping layers", KS_TEST_OVERLAP | KS_TEST_ADVERSE, 11);
    test_code("adverse order, overlapping layers, z 256",
              KS_TEST_OVERLAP | KS_TEST_ADVERSE | KS_TEST_Z256, 12);
    test_code("adverse order, column in three consecutive layers, z 256",
              KS_TEST_TRIPLE_LAYER | KS_TEST_ADVERSE | KS_TEST_Z256, 13);
    test_code("adverse order, column degree 16", KS_TEST_COL_DEGREE16 | KS_TEST_ADVERSE, 14);
    test_code("adverse order, column degree 16, z 256",
              KS_TEST_COL_DEGREE16 | KS_TEST_ADVERSE | KS_TEST_Z256, 15);
    test_code("adverse order, mb 2", KS_TEST_MB2 | KS_TEST_ADVERSE, 16);
    test_code("adverse order, mb 2, z 256", KS_TEST_MB2 | KS_TEST_ADVERSE | KS_TEST_Z256, 17);
    test_code("adverse order, row degrees 4 and 64", KS_TEST_MIXED_DEGREE | KS_TEST_ADVERSE, 18);
    check(ks_code_make_test(SLOT_TEST, KS_TEST_OVERLAP | KS_TEST_ADVERSE, 19) == 0,
          "model refused the overlap code");
    check(ks_code_make_test(SLOT_OTHER, KS_TEST_OVERLAP | KS_TEST_ADVERSE | KS_TEST_Z256, 20) == 0,
          "model refused the overlap code with z 256");
    begin
      int stops_before;
      stops_before = stops_with_forwards;
      test_stop_then_loaded("adverse order, stop in mid-iteration, then another code", SLOT_TEST,
                            SLOT_OTHER, 6000);
      check(stops_with_forwards > stops_before, "no stop came with forwarded reads in flight");
    end
    test_mixed_codes();
    test_reset();

    measure_cycles("default code", SLOT_DEFAULT, 1000, per_codeword);
    check(per_codeword <= CYCLE_TARGET, $sformatf(
          "%0d cycles per codeword, target %0d", per_codeword, CYCLE_TARGET));
    measure_test_code("adverse order, overlapping layers", KS_TEST_OVERLAP | KS_TEST_ADVERSE, 31);
    measure_test_code("adverse order, overlapping layers, z 256",
                      KS_TEST_OVERLAP | KS_TEST_ADVERSE | KS_TEST_Z256, 32);
    measure_test_code("adverse order, column degree 16", KS_TEST_COL_DEGREE16 | KS_TEST_ADVERSE,
                      33);
    measure_test_code("adverse order, mb 2", KS_TEST_MB2 | KS_TEST_ADVERSE, 34);
    measure_test_code("adverse order, row degrees 4 and 64", KS_TEST_MIXED_DEGREE | KS_TEST_ADVERSE,
                      35);

    for (int k = 2; k <= 6; k++) begin
      $display("%s: reads forwarded from W%0d: %0d", NAME, k, forwards[k]);
      check(forwards[k] != 0, $sformatf("no read was forwarded from W%0d", k));
    end

    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s %0d errors", NAME, errors);
    $finish;
  end

endmodule
