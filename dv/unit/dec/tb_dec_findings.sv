module tb_dec_findings;
  import ks_pkg::*;

  // reference model
  `include "dv/model/ks_model_dpi.svh"

  // hard decisions with chosen failing checks
  import "DPI-C" function int dec_syndrome_prepare(input int slot);
  import "DPI-C" function int dec_syndrome_clear();
  import "DPI-C" function int dec_syndrome_add(
    input int layer,
    input int lane
  );
  import "DPI-C" function int dec_syndrome_bit(input int bit_index);

  localparam int KS_IMG_SCHEDULE = 'h800;
  localparam int KS_P_Z = 1;
  localparam int KS_P_MB = 2;
  localparam int KS_P_NB = 3;
  localparam int KS_P_E = 4;
  localparam int KS_TEST_SMALL = 0;
  localparam int KS_TEST_MB2 = 2;
  localparam int KS_TEST_MIXED_DEGREE = 3;
  localparam int KS_TEST_COL_DEGREE16 = 4;
  localparam int KS_TEST_LARGEST = 6;
  localparam int KS_TEST_OVERLAP = 7;
  localparam int KS_TEST_Z256 = 'h100;
  localparam int KS_TEST_ADVERSE = 'h200;
  localparam int KS_CH_AWGN = 0;
  localparam int KS_TR_LAYER = 0;
  localparam int KS_TR_PARITY_LANES = 1;
  localparam int KS_TR_FLIPS = 2;

  localparam int SLOT_DEFAULT = 0;
  localparam int SLOT_TEST = 1;
  localparam int WEIGHT_FULL = 3;
  localparam int SEARCH_SEEDS = 400;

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

  // reductions of the lanes' parity failures that the stop verdict must not use
  typedef enum int {
    XOR_16,
    XOR_32,
    XOR_16_UNMASKED,
    XOR_32_UNMASKED,
    REDUCTIONS
  } reduction_e;

  string name;

  `include "dec_dut.svh"

  int errors = 0;
  longint cycle = 0;
  longint watchdog_limit = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $fatal(1, "%s: watchdog expired at cycle %0d", name, cycle);
    end
  end

  // cover points of the test plan
  int covers[string];

  function automatic void reach(string point);
    if (covers.exists(point)) covers[point]++;
    else covers[point] = 1;
  endfunction

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s: %s", name, what);
    end
  endfunction

  // frames of the running case, in start order
  frame_t jobs        [$];
  frame_t buffer_frame[2];
  int     frames_done;
  bit     buffer_busy [2];
  longint start_cycle [$];
  longint done_cycle  [$];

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

  `include "dec_tasks.svh"

  task automatic run_case(input string label, input longint limit);
    int frames;
    frames = jobs.size();
    start_cycle.delete();
    done_cycle.delete();
    watchdog_limit = cycle + limit;
    fork
      dispatch();
      writeback(frames);
    join
    watchdog_limit = 0;
    $display("%s: %s, %0d frames in %0d cycles", name, label, frames,
             done_cycle[$] - start_cycle[0]);
  endtask

  // parity failures in an even number of slices

  // Verdict of a reduction over the failing lanes of one layer step. Without the Z mask the upper
  // half of a Z of 128 holds a copy of the lower half, so lane k fails with lane k - 128.
  function automatic bit reduced_failure(logic [LANES-1:0] failing, int z, reduction_e reduction);
    int group;
    int lanes;
    bit result;
    group  = (reduction == XOR_16 || reduction == XOR_16_UNMASKED) ? 16 : 32;
    lanes  = (reduction == XOR_16_UNMASKED || reduction == XOR_32_UNMASKED) ? LANES : z;
    result = 1'b0;
    for (int first = 0; first < lanes; first += group) begin
      bit slice_failure;
      slice_failure = 1'b0;
      for (int k = first; k < first + group; k++) slice_failure |= failing[k%z];
      result ^= slice_failure;
    end
    return result;
  endfunction

  // Outcome of a core whose verdict takes the parity from the given reduction. Until it stops it
  // processes the same layers as the model, so its stop follows from the model's trace.
  function automatic bit wrong_outcome(frame_t frame, reduction_e reduction);
    int run;
    run = 0;
    for (int step = 0; step < frame.layers; step++) begin
      logic [LANES-1:0] failing;
      bit clean;
      failing = '0;
      if (ks_dec_trace(step, KS_TR_PARITY_LANES) != 0) begin
        for (int k = 0; k < frame.z; k++) failing[k] = ks_dec_trace_parity(step, k) == 1;
      end
      clean = ks_dec_trace(step, KS_TR_FLIPS) == 0 && !reduced_failure(failing, frame.z, reduction);
      run = clean ? run + 1 : 0;
      if (run == frame.mb) begin
        return !(frame.converged == 1 && (step + frame.mb) / frame.mb == frame.iterations);
      end
    end
    return 1'b0;
  endfunction

  // Hard decisions whose only failing checks are the given lanes of one layer, every LLR of
  // magnitude 24 or more. The check messages reach 22 at most, so no decision flips, the
  // failures stay and the model never converges.
  task automatic parity_case(input string label, input int slot, input int layer,
                             input int lanes[$], input int budget, input bit catch_masked);
    frame_t frame;
    int handle;
    int first_step;
    check(dec_syndrome_prepare(slot) == 0, {label, ": parity part of the code is singular"});
    void'(dec_syndrome_clear());
    foreach (lanes[i]) void'(dec_syndrome_add(layer, lanes[i]));
    handle = ks_frame_new_data(slot, 7000 + layer);
    for (int n = 0; n < ks_code_param(slot, KS_P_NB) * ks_code_param(slot, KS_P_Z); n++) begin
      int magnitude;
      magnitude = $urandom_range(63, 24);
      void'(ks_frame_set_llr(handle, n, dec_syndrome_bit(n) == 1 ? -magnitude : magnitude));
    end
    frame = decode_frame(slot, handle, budget);

    // the stimulus must be what the case claims
    first_step = -1;
    for (int step = 0; step < frame.layers && first_step < 0; step++) begin
      if (ks_dec_trace(step, KS_TR_LAYER) == layer) first_step = step;
    end
    check(first_step >= 0, {label, ": the model never processed the layer"});
    check(ks_dec_trace(first_step, KS_TR_PARITY_LANES) == lanes.size(), $sformatf(
          "%s: %0d lanes fail, %0d intended",
          label,
          ks_dec_trace(
              first_step, KS_TR_PARITY_LANES
          ),
          lanes.size()
          ));
    foreach (lanes[i]) begin
      check(ks_dec_trace_parity(first_step, lanes[i]) == 1, $sformatf(
            "%s: lane %0d does not fail", label, lanes[i]));
    end
    check(frame.converged == 0, {label, ": the model converged"});
    if (catch_masked) begin
      check(wrong_outcome(frame, XOR_16) && wrong_outcome(frame, XOR_32), {
            label, ": an XOR across slices would not change the outcome"});
      reach("xor across slices exposed");
    end
    check(wrong_outcome(frame, XOR_16_UNMASKED) && wrong_outcome(frame, XOR_32_UNMASKED), {
          label, ": an XOR without the Z mask would not change the outcome"});
    reach("xor without the z mask exposed");
    if (frame.z == 256 && lanes.size() == 2) reach("parity fails in two slices at z 256");
    if (frame.z == 256 && lanes.size() == 4) reach("parity fails in four slices at z 256");
    if (frame.z == 128 && lanes.size() == 1) reach("parity fails in one lane at z 128");
    if (frame.z == 128 && lanes.size() == 2) reach("parity fails in two slices at z 128");

    jobs.push_back(frame);
    run_case(label, 200000);
  endtask

  // Noisy frames that end in a trapping set, on which an XOR across slices would stop the decode.
  // The trace of each must be read before the next model decode replaces it.
  task automatic channel_frames(input string label, input int slot, input int snr_mdb,
                                input int wanted);
    int found;
    int unsigned seed;
    found = 0;
    seed  = 100;
    while (found < wanted && seed < 100 + SEARCH_SEEDS) begin
      frame_t frame;
      int handle;
      handle = ks_frame_new(slot, KS_CH_AWGN, snr_mdb, seed);
      void'(ks_frame_merge(handle, 0, WEIGHT_FULL, 0, WEIGHT_FULL));
      frame = decode_frame(slot, handle, 20);
      if (wrong_outcome(frame, XOR_16) && wrong_outcome(frame, XOR_32)) begin
        jobs.push_back(frame);
        found++;
        reach("xor across slices exposed on a noisy frame");
        $display("%s: %s, seed %0d, converged %0d after %0d iterations", name, label, seed,
                 frame.converged, frame.iterations);
      end else begin
        void'(ks_frame_free(handle));
      end
      seed++;
    end
    check(found == wanted, $sformatf("%s: %0d of %0d frames found", label, found, wanted));
    run_case(label, 400000);
  endtask

  task automatic test_parity_slices();
    check(ks_code_load_default(SLOT_DEFAULT) == 0, "model refused the default code");
    parity_case("default code, lanes 10 and 200 of layer 5", SLOT_DEFAULT, 5, '{10, 200}, 4, 1);
    parity_case("default code, lanes 10, 70, 140 and 200 of layer 15", SLOT_DEFAULT, 15,
                '{10, 70, 140, 200}, 3, 1);
    parity_case("default code, lanes 0 and 255 of layer 0", SLOT_DEFAULT, 0, '{0, 255}, 3, 1);

    check(ks_code_make_test(SLOT_TEST, KS_TEST_OVERLAP | KS_TEST_ADVERSE | KS_TEST_Z256, 51) == 0,
          "model refused the overlap code");
    parity_case("adverse order, overlapping layers, z 256, lanes 31 and 32 of layer 2", SLOT_TEST,
                2, '{31, 32}, 4, 1);

    check(ks_code_make_test(SLOT_TEST, KS_TEST_SMALL, 52) == 0, "model refused the small code");
    parity_case("z 128, lane 10 of layer 2", SLOT_TEST, 2, '{10}, 4, 0);
    parity_case("z 128, lanes 10 and 100 of layer 1", SLOT_TEST, 1, '{10, 100}, 4, 1);

    check(ks_code_make_test(SLOT_TEST, KS_TEST_OVERLAP | KS_TEST_ADVERSE, 53) == 0,
          "model refused the overlap code");
    parity_case("adverse order, overlapping layers, z 128, lanes 0 and 127 of layer 3", SLOT_TEST,
                3, '{0, 127}, 3, 1);
    parity_case("adverse order, overlapping layers, z 128, lane 127 of layer 0", SLOT_TEST, 0,
                '{127}, 3, 0);

    check(ks_code_make_test(SLOT_TEST, KS_TEST_MB2 | KS_TEST_ADVERSE, 54) == 0,
          "model refused the mb 2 code");
    parity_case("adverse order, mb 2, z 128, lanes 63 and 64 of layer 0", SLOT_TEST, 0, '{63, 64},
                4, 1);

    check(ks_code_make_test(SLOT_TEST, KS_TEST_SMALL, 52) == 0, "model refused the small code");
    channel_frames("z 128, AWGN frames", SLOT_TEST, 2000, 2);
  endtask

  // stop in mid-iteration with the next layer's writes in flight

  // Degree of each layer, from the schedule, for the cover points.
  function automatic int layer_degree(int slot, int layer);
    int current;
    int degree;
    current = 0;
    degree  = 0;
    for (int e = 0; e < ks_code_param(slot, KS_P_E); e++) begin
      int unsigned word;
      word = ks_code_image_word(slot, KS_IMG_SCHEDULE + e);
      if (current == layer) degree++;
      if (word[23]) current++;
    end
    return degree;
  endfunction

  // Frames that converge at a layer other than the last of an iteration. The first half of the
  // search takes each stopping layer once. A frame must decode for longer than the unload of the
  // frame before it and the load of the next, so that the next codeword is started before it
  // stops, and a decode takes at least one cycle a circulant.
  task automatic stop_frames(input string label, input int slot, input int snr_mdb,
                             input int wanted, input string point);
    bit taken[int];
    int found;
    int unsigned seed;
    found = 0;
    seed  = 9000;
    while (found < wanted && seed < 9000 + SEARCH_SEEDS) begin
      frame_t frame;
      int handle;
      int stop_layer;
      bit repeated;
      handle = ks_frame_new(slot, KS_CH_AWGN, snr_mdb, seed);
      void'(ks_frame_merge(handle, 0, WEIGHT_FULL, 0, WEIGHT_FULL));
      frame = decode_frame(slot, handle, 20);
      stop_layer = (frame.layers - 1) % frame.mb;
      repeated = taken.exists(stop_layer) && seed < 9000 + SEARCH_SEEDS / 2;
      if (frame.converged == 1 && frame.layers % frame.mb != 0 && !repeated
          && frame.layers * frame.count / frame.mb > frame.count + 2 * frame.nb + 32) begin
        jobs.push_back(frame);
        found++;
        taken[stop_layer] = 1'b1;
        reach(point);
        if (layer_degree(slot, stop_layer) == 64 && layer_degree(slot, stop_layer + 1) == 4) begin
          reach("stop at a degree-64 layer ahead of a degree-4 layer");
        end
        $display("%s: %s, frame %0d stops at layer %0d of iteration %0d", name, label,
                 frame.handle, stop_layer, frame.iterations);
      end else begin
        void'(ks_frame_free(handle));
      end
      seed++;
    end
    check(found == wanted, $sformatf("%s: %0d of %0d frames found", label, found, wanted));
  endtask

  task automatic stop_case(input string label, input int kind, input int seed, input int snr_mdb,
                           input int wanted, input string point);
    if (kind < 0) begin
      check(ks_code_load_default(SLOT_TEST) == 0, "model refused the default code");
    end else begin
      check(ks_code_make_test(SLOT_TEST, kind, seed) == 0, {label, ": model refused the code"});
    end
    stop_frames(label, SLOT_TEST, snr_mdb, wanted, point);
    run_case(label, 2000000);
    for (int i = 0; i + 1 < done_cycle.size(); i++) begin
      check(start_cycle[i+1] < done_cycle[i], $sformatf(
            "%s: frame %0d was not started before frame %0d stopped", label, i + 1, i));
      if (start_cycle[i+1] < done_cycle[i]) reach("next codeword started before the stop");
    end
  endtask

  task automatic test_stop_in_flight();
    stop_case("default code", -1, 0, 2000, 6, "stop in mid-iteration on default code");
    stop_case("adverse order, overlapping layers", KS_TEST_OVERLAP | KS_TEST_ADVERSE, 61, 1500, 4,
              "stop in mid-iteration on overlapping layers");
    stop_case("adverse order, overlapping layers, z 256",
              KS_TEST_OVERLAP | KS_TEST_ADVERSE | KS_TEST_Z256, 62, 2000, 3,
              "stop in mid-iteration on overlapping layers");
    stop_case("adverse order, column degree 16", KS_TEST_COL_DEGREE16 | KS_TEST_ADVERSE, 63, 4000,
              4, "stop in mid-iteration on column degree 16");
    stop_case("adverse order, column degree 16, z 256",
              KS_TEST_COL_DEGREE16 | KS_TEST_ADVERSE | KS_TEST_Z256, 64, 4000, 3,
              "stop in mid-iteration on column degree 16");
    stop_case("adverse order, mb 2", KS_TEST_MB2 | KS_TEST_ADVERSE, 65, 2500, 3,
              "stop in mid-iteration on mb 2");
    stop_case("adverse order, mb 2, z 256", KS_TEST_MB2 | KS_TEST_ADVERSE | KS_TEST_Z256, 66, 2500,
              3, "stop in mid-iteration on mb 2");
    stop_case("adverse order, row degrees 4 and 64", KS_TEST_MIXED_DEGREE | KS_TEST_ADVERSE, 67,
              3500, 4, "stop in mid-iteration on row degrees 4 and 64");
  endtask

  // the largest code of the specification

  // Frames of the largest code from seeds on, picked by how the model decodes them: the whole
  // budget without convergence, or a stop in mid-iteration.
  task automatic largest_frames(input int slot, input int snr_mdb, input int budget, input bit stop,
                                input int wanted);
    int found;
    int unsigned seed;
    found = 0;
    seed  = 9700 + snr_mdb / 10 + budget;
    while (found < wanted && seed < 9700 + snr_mdb / 10 + budget + SEARCH_SEEDS) begin
      frame_t frame;
      int handle;
      bit fits;
      handle = ks_frame_new(slot, KS_CH_AWGN, snr_mdb, seed);
      void'(ks_frame_merge(handle, 0, WEIGHT_FULL, 0, WEIGHT_FULL));
      frame = decode_frame(slot, handle, budget);
      fits = stop ? frame.converged == 1 && frame.layers % frame.mb != 0
                  : frame.converged == 0 && frame.iterations == budget;
      if (fits) begin
        jobs.push_back(frame);
        found++;
        reach(stop ? "stop in mid-iteration on the largest code"
                   : "largest code ran the whole budget");
        $display("%s: frame %0d at %0d mdB, budget %0d, converged %0d after %0d layers", name,
                 frame.handle, snr_mdb, budget, frame.converged, frame.layers);
      end else begin
        void'(ks_frame_free(handle));
      end
      seed++;
    end
    check(found == wanted, $sformatf(
          "%0d of %0d frames of the largest code found at %0d mdB", found, wanted, snr_mdb));
  endtask

  task automatic largest_case(input string label, input int kind, input int seed, input int z);
    check(ks_code_make_test(SLOT_TEST, kind, seed) == 0, {label, ": model refused the code"});
    check(ks_code_param(SLOT_TEST, KS_P_Z) == z && ks_code_param(SLOT_TEST, KS_P_MB) == 16
          && ks_code_param(SLOT_TEST, KS_P_NB) == 160 && ks_code_param(SLOT_TEST, KS_P_E) == 640,
          $sformatf("%s: the code has Z %0d, Mb %0d, Nb %0d and %0d circulants", label,
                    ks_code_param(SLOT_TEST, KS_P_Z), ks_code_param(SLOT_TEST, KS_P_MB),
                    ks_code_param(SLOT_TEST, KS_P_NB), ks_code_param(SLOT_TEST, KS_P_E)));
    largest_frames(SLOT_TEST, 1000, 6, 1'b0, 1);
    largest_frames(SLOT_TEST, 2000, 20, 1'b1, 2);
    largest_frames(SLOT_TEST, 1500, 20, 1'b1, 1);
    run_case(label, 400000);
    for (int i = 0; i + 1 < done_cycle.size(); i++) begin
      if (start_cycle[i+1] < done_cycle[i]) reach("next codeword started before the stop");
    end
    if (z == 256) reach("largest code at z 256");
  endtask

  task automatic test_core_largest();
    string required[$];
    required = {
      "largest code at z 256",
      "stop in mid-iteration on the largest code",
      "largest code ran the whole budget",
      "next codeword started before the stop"
    };
    largest_case("largest code, z 256", KS_TEST_LARGEST | KS_TEST_Z256, 71, 256);
    largest_case("largest code, z 256, adverse order",
                 KS_TEST_LARGEST | KS_TEST_Z256 | KS_TEST_ADVERSE, 72, 256);
    largest_case("largest code, z 128", KS_TEST_LARGEST, 73, 128);
    foreach (required[i]) begin
      check(covers.exists(required[i]), {"cover point not reached: ", required[i]});
    end
  endtask

  // reset under traffic

  // Random data never converges, so the decode runs its whole budget.
  function automatic frame_t random_frame(int slot, int seed, int budget);
    int handle;
    handle = ks_frame_new_data(slot, seed);
    for (int n = 0; n < ks_code_param(slot, KS_P_NB) * ks_code_param(slot, KS_P_Z); n++) begin
      void'(ks_frame_set_llr(handle, n, $urandom_range(126) - 63));
    end
    return decode_frame(slot, handle, budget);
  endfunction

  // The reset starts `delay` cycles after the issue of a read forwarded from the chosen write stage
  // and lasts `length` cycles. The frame that it drops is then decoded again, ahead of a new one.
  task automatic reset_case(input ks_dec_pkg::forward_e forward, input int offset, input int delay,
                            input int length, input int seed);
    string  point;
    string  label;
    frame_t frame;
    frame_t other;
    point = $sformatf("%s reset with a w%0d forward in flight",
                      length == 1 ? "one-cycle" : "two-cycle", int'(forward));
    label = $sformatf("%s, reset from cycle %0d after the issue", point, delay);
    frame = random_frame(SLOT_TEST, seed, 30);
    other = random_frame(SLOT_TEST, seed + 1, 30);
    check(frame.converged == 0 && frame.iterations == 30, {label, ": the model converged"});

    // decode in flight
    watchdog_limit = cycle + 20000;
    buffer_busy[0] = 1'b1;
    buffer_frame[0] = frame;
    fill_buffer(1'b0, frame);
    start_buffer(1'b0, frame);
    repeat (offset) @(posedge i_clk);
    do @(posedge i_clk); while (!(dut.issue_valid && dut.issue_forward == forward));
    repeat (delay - 1) @(posedge i_clk);
    check(!done_valid, {label, ": the decode ended before the reset"});

    i_rst_n <= 1'b0;
    repeat (length) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    watchdog_limit = 0;
    buffer_busy[0] = 1'b0;
    reach(point);

    // dropped frame again, and a new one
    jobs.push_back(frame);
    jobs.push_back(other);
    run_case(label, 40000);
  endtask

  task automatic test_reset_in_flight();
    string required[$];
    required = {
      "one-cycle reset with a w2 forward in flight",
      "two-cycle reset with a w2 forward in flight",
      "one-cycle reset with a w3 forward in flight"
    };
    check(ks_code_make_test(SLOT_TEST, KS_TEST_OVERLAP | KS_TEST_ADVERSE, 81) == 0,
          "model refused the overlap code");
    check(ks_code_param(SLOT_TEST, KS_P_Z) == 128 && ks_code_param(SLOT_TEST, KS_P_MB) == 4
          && ks_code_param(SLOT_TEST, KS_P_NB) == 20, $sformatf(
          "the code has Z %0d, Mb %0d and Nb %0d", ks_code_param(SLOT_TEST, KS_P_Z),
          ks_code_param(SLOT_TEST, KS_P_MB), ks_code_param(SLOT_TEST, KS_P_NB)));

    // A W2 forward reaches its commit two cycles after it enters the read pipeline, a W3 forward
    // one cycle after, so the delays put the reset on each cycle between forward and commit.
    reset_case(ks_dec_pkg::FORWARD_W2, 100, 1, 1, 8100);
    reset_case(ks_dec_pkg::FORWARD_W2, 300, 1, 2, 8102);
    reset_case(ks_dec_pkg::FORWARD_W2, 700, 2, 1, 8104);
    reset_case(ks_dec_pkg::FORWARD_W2, 1100, 2, 2, 8106);
    reset_case(ks_dec_pkg::FORWARD_W2, 1500, 3, 1, 8108);
    reset_case(ks_dec_pkg::FORWARD_W2, 1900, 3, 2, 8110);

    // the overlap code forwards nothing from W3, the small code does now and then
    check(ks_code_make_test(SLOT_TEST, KS_TEST_SMALL, 81) == 0, "model refused the small code");
    reset_case(ks_dec_pkg::FORWARD_W3, 200, 1, 1, 8112);
    reset_case(ks_dec_pkg::FORWARD_W3, 900, 2, 1, 8114);
    foreach (required[i]) begin
      check(covers.exists(required[i]), {"cover point not reached: ", required[i]});
    end
  endtask

  initial begin
    string test;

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
    if (!$value$plusargs("test=%s", test)) test = "";
    name = {"tb_dec_", test};

    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    case (test)
      "parity_slices": test_parity_slices();
      "stop_in_flight": test_stop_in_flight();
      "core_largest": test_core_largest();
      "reset_in_flight": test_reset_in_flight();
      default: check(0, {"unknown test ", test});
    endcase

    foreach (covers[point]) $display("cover %s: %0d", point, covers[point]);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
