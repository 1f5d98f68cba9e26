localparam int KS_REG_CAL_FRAME_THRESHOLD = 9;
localparam int KS_JF_DIE_CLASS_A = 12;
localparam int KS_JF_DIE_CLASS_B = 13;

localparam bit [15:0] R_CAL_MIN_COUNT = 'h4004;
localparam bit [15:0] R_CAL_SCALE = 'h4008;
localparam bit [15:0] R_CAL_FRAME_THRESHOLD = 'h400C;
localparam bit [15:0] R_CAL_STATUS = 'h4010;
localparam bit [15:0] R_CAL_COUNT_SELECT = 'h4014;
localparam bit [15:0] R_CAL_COUNT = 'h4018;
localparam bit [15:0] R_CAL_FRAMES = 'h401C;

localparam int CAL_ENABLE = 1;
localparam int CAL_DERIVE = 2;
localparam int CAL_CLEAR = 4;
localparam int CAL_BUSY = 1;
localparam int CAL_CLAIMED = 2;
localparam int LLR_SWAP_PENDING = 1;
localparam int LLR_CAL_HOLDS = 2;
localparam int IRQ_CALIBRATION = 16;

// completions against the model's counts, whichever test runs
class ks_cal_scoreboard;
  ks_scoreboard sb;

  bit enabled;
  bit enabled_since_reset;
  int flagged;
  int threshold_reached;
  int flagged_by_slot[int];
  int ends_seen;
  int held_last;

  // a test that orders the model's count itself takes flagged frames from here
  bit defer_counts;
  ks_job deferred[$];

  function new(ks_scoreboard owner);
    sb = owner;
  endfunction

  function void on_reset();
    void'(ks_cal_reset());
    enabled = 0;
    enabled_since_reset = 0;
    threshold_reached = 0;
  endfunction

  // Every CALIBRATION interrupt that firmware has seen ends one derivation of the model. A derivation
  // that the frame threshold starts at such an end takes the tables at once, because no test holds
  // the lock then, and its own interrupt can come before a test looks.
  function void derivation_ends(int interrupts);
    int result;
    while (ends_seen < interrupts) begin
      ends_seen++;
      held_last = ks_cal_held_frames();
      result = ks_cal_derive_end();
      if (result < 0) tb_error("CALIBRATION interrupt with no derivation busy in the model");
      if (result == 1) begin
        threshold_reached++;
        sb.hit("cal derivation started at the end of another");
        void'(ks_cal_derive_take());
      end
    end
  endfunction

  function void on_completion(ks_job job, int flags);
    int status;

    if (!(flags & FL_CALIBRATED)) return;
    status = ks_job_field(job.model, KS_JF_STATUS);
    if (!enabled_since_reset) begin
      tb_error($sformatf("%s: CALIBRATED set with calibration never enabled", job.name()));
      return;
    end
    if (!(status inside {ST_CORRECTED, ST_CORRECTED_SINGLE, ST_HOST_ERROR}) ||
        !ks_job_field(job.model, KS_JF_CONVERGED) || !ks_dec_crc_ok(job.frame)) begin
      tb_error($sformatf("%s: CALIBRATED set, but the model's last decode (status %0d) was not corrected",
                         job.name(), status));
      return;
    end

    job.calibrated = 1;
    if (defer_counts) deferred.push_back(job);
    else count(job);
  endfunction

  function void count(ks_job job);
    int status = ks_job_field(job.model, KS_JF_STATUS);
    int result;
    result = ks_cal_count_frame_tracked(job.code_slot, job.frame, ks_job_field(job.model, KS_JF_DIE_CLASS_A),
                                        ks_job_field(job.model, KS_JF_WEIGHT_A),
                                        ks_sense_record(job.sense_offsets[0]),
                                        ks_job_field(job.model, KS_JF_DIE_CLASS_B),
                                        ks_job_field(job.model, KS_JF_WEIGHT_B),
                                        ks_sense_record(job.sense_offsets[1]));
    if (result < 0) tb_error($sformatf("%s: model refused to count the frame", job.name()));
    sb.track.after_count(job);
    if (result == 1) threshold_reached++;
    if (ks_cal_holding()) sb.hit("cal frame held in the model");
    flagged++;
    if (flagged_by_slot.exists(job.code_slot)) flagged_by_slot[job.code_slot]++;
    else flagged_by_slot[job.code_slot] = 1;
    sb.hit("cal count");
    if (status == ST_HOST_ERROR) sb.hit("cal count of a host error job");
    if (ks_job_field(job.model, KS_JF_EXCLUDED) != 0) sb.hit("cal count with a replica excluded");
  endfunction
endclass
