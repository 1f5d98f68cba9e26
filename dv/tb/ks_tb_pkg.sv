package ks_tb_pkg;

  // reference model
  `include "dv/model/ks_model_dpi.svh"

  // model constants
  localparam int KS_TEST_SMALL = 0;
  localparam int KS_TEST_LARGEST = 6;
  localparam int KS_TEST_Z256 = 'h100;
  localparam int KS_P_VALID = 0;
  localparam int KS_P_Z = 1;
  localparam int KS_P_MB = 2;
  localparam int KS_P_NB = 3;
  localparam int KS_P_E = 4;
  localparam int KS_P_N = 5;
  localparam int KS_P_K = 6;
  localparam int KS_P_DATA_BYTES = 7;
  localparam int KS_IMG_PARAM = 'h000;
  localparam int KS_IMG_COUNT = 'h001;
  localparam int KS_IMG_COLUMN_VIEW = 'h400;
  localparam int KS_IMG_SCHEDULE = 'h800;
  localparam int KS_CH_AWGN = 0;
  localparam int KS_CH_TLC = 1;
  localparam int KS_CH_BURST = 2;
  localparam int KS_CH_ERASED = 3;
  localparam int KS_CH_MISDIRECTED = 4;
  localparam int KS_CH_CLEAN = 5;
  localparam int KS_CFG_BURST_START = 3;
  localparam int KS_CFG_BURST_LENGTH = 4;
  localparam int KS_REG_ERASED_THRESHOLD = 0;
  localparam int KS_REG_GARBAGE_THRESHOLD = 1;
  localparam int KS_REG_WEIGHT_THRESHOLD1 = 2;
  localparam int KS_REG_WEIGHT_THRESHOLD2 = 3;
  localparam int KS_REG_WEIGHT_THRESHOLD3 = 4;
  localparam int KS_REG_ITER_MAX = 5;
  localparam int KS_REG_ITER_DEFAULT = 6;
  localparam int KS_REG_CAL_MIN_COUNT = 7;
  localparam int KS_REG_CAL_SCALE = 8;
  localparam int KS_CL_ERASED_JOB = 'h10;
  localparam int KS_CL_ERASED_A = 'h40;
  localparam int KS_CL_ERASED_B = 'h80;
  localparam int KS_JF_DONE = 0;
  localparam int KS_JF_STATUS = 1;
  localparam int KS_JF_PASSES = 2;
  localparam int KS_JF_ITERATIONS = 3;
  localparam int KS_JF_SYNDROME_A = 4;
  localparam int KS_JF_SYNDROME_B = 5;
  localparam int KS_JF_EXCLUDED = 6;
  localparam int KS_JF_FLAGS = 7;
  localparam int KS_JF_DMA_BYTES = 8;
  localparam int KS_JF_WEIGHT_A = 9;
  localparam int KS_JF_WEIGHT_B = 10;
  localparam int KS_JF_CONVERGED = 11;
  localparam int KS_JF_ZERO_A = 14;
  localparam int KS_JF_ZERO_B = 15;
  localparam int KS_EB_DELAY_MIN = 0;
  localparam int KS_EB_DELAY_MAX = 1;
  localparam int KS_EB_DELIVERED = 2;
  localparam int KS_EB_TIMED_OUT = 3;
  localparam int KS_EB_NOT_COUNTED = 4;
  localparam int KS_EB_COUNTED = 5;

  // replica outcome of a pass, as the model numbers them
  typedef enum int {
    OUT_DELIVERED = 0,
    OUT_SENSE_FAIL = 1,
    OUT_TIMEOUT = 2,
    OUT_SHORT = 3,
    OUT_LONG = 4,
    OUT_BLOCKED = 5
  } outcome_e;

  // what the flash back end does with one replica of one pass
  typedef enum int {
    PLAN_NORMAL,
    PLAN_ERASED,
    PLAN_MISDIRECTED,
    PLAN_SENSE_FAIL,
    PLAN_NO_SENSE_RESPONSE,
    PLAN_LATE_SENSE_RESPONSE,
    PLAN_TRANSFER_FAIL,
    PLAN_NO_PACKET,
    PLAN_SHORT,
    PLAN_LONG,
    PLAN_DUPLICATE,
    PLAN_STALL,
    PLAN_STALL_EXPIRE,
    PLAN_TRANSFER_OK_RESPONSE,
    PLAN_BLOCKED,
    PLAN_WINDOW,
    PLAN_TWIN_PORTS
  } plan_e;

  // completion status and reject causes
  localparam int ST_CORRECTED = 0;
  localparam int ST_CORRECTED_SINGLE = 1;
  localparam int ST_ERASED = 2;
  localparam int ST_UNCORRECTABLE = 3;
  localparam int ST_REJECTED = 4;
  localparam int ST_HOST_ERROR = 5;
  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_TAG_RANGE = 1;
  localparam int CAUSE_TAG_BUSY = 2;
  localparam int CAUSE_CODE = 3;
  localparam int CAUSE_PASSES = 4;
  localparam int CAUSE_RECIPE = 5;
  localparam int CAUSE_LOCATOR = 6;
  localparam int CAUSE_SAME_CHANNEL = 7;
  localparam int CAUSE_DEST_ALIGN = 8;

  // completion flags
  localparam int FL_TIMEOUT_A = 'h0001;
  localparam int FL_TIMEOUT_B = 'h0002;
  localparam int FL_PACKET_A = 'h0004;
  localparam int FL_PACKET_B = 'h0008;
  localparam int FL_ERASED_A = 'h0010;
  localparam int FL_ERASED_B = 'h0020;
  localparam int FL_CRC_FAIL = 'h0040;
  localparam int FL_CALIBRATED = 'h0080;
  localparam int FL_SENSE_FAIL_A = 'h0100;
  localparam int FL_SENSE_FAIL_B = 'h0200;
  localparam int FL_GARBAGE_A = 'h0400;
  localparam int FL_GARBAGE_B = 'h0800;
  localparam int FL_BLOCKED_A = 'h1000;
  localparam int FL_BLOCKED_B = 'h2000;

  // registers
  localparam bit [15:0] R_ID = 'h000;
  localparam bit [15:0] R_BUILD = 'h004;
  localparam bit [15:0] R_CTRL = 'h008;
  localparam bit [15:0] R_STATUS = 'h00C;
  localparam bit [15:0] R_IRQ_STATUS = 'h010;
  localparam bit [15:0] R_IRQ_ENABLE = 'h014;
  localparam bit [15:0] R_FETCH_ERR_INDEX = 'h018;
  localparam bit [15:0] R_HALT_CLEAR = 'h01C;
  localparam bit [15:0] R_SQ_BASE_LO = 'h020;
  localparam bit [15:0] R_SQ_BASE_HI = 'h024;
  localparam bit [15:0] R_SQ_SIZE = 'h028;
  localparam bit [15:0] R_SQ_TAIL = 'h02C;
  localparam bit [15:0] R_SQ_HEAD = 'h030;
  localparam bit [15:0] R_CQ_BASE_LO = 'h040;
  localparam bit [15:0] R_CQ_BASE_HI = 'h044;
  localparam bit [15:0] R_CQ_SIZE = 'h048;
  localparam bit [15:0] R_CQ_HEAD = 'h04C;
  localparam bit [15:0] R_CQ_TAIL = 'h050;
  localparam bit [15:0] R_CQ_PHASE = 'h054;
  localparam bit [15:0] R_ITER_DEFAULT = 'h060;
  localparam bit [15:0] R_ITER_MAX = 'h064;
  localparam bit [15:0] R_TIMEOUT = 'h068;
  localparam bit [15:0] R_ERASED_THRESHOLD = 'h070;
  localparam bit [15:0] R_GARBAGE_THRESHOLD = 'h074;
  localparam bit [15:0] R_WEIGHT_THRESHOLD1 = 'h078;
  localparam bit [15:0] R_WEIGHT_THRESHOLD2 = 'h07C;
  localparam bit [15:0] R_WEIGHT_THRESHOLD3 = 'h080;
  localparam bit [15:0] R_JOBS_ACCEPTED = 'h090;
  localparam bit [15:0] R_JOBS_REJECTED = 'h094;
  localparam bit [15:0] R_JOBS_COMPLETED = 'h098;
  localparam bit [15:0] R_CODE_SELECT = 'h1000;
  localparam bit [15:0] R_CODE_ADDR = 'h1004;
  localparam bit [15:0] R_CODE_DATA = 'h1008;
  localparam bit [15:0] R_CODE_COMMIT = 'h100C;
  localparam bit [15:0] R_CODE_STATUS = 'h1010;
  localparam bit [15:0] R_CODE_REFS = 'h1020;
  localparam bit [15:0] R_LLR_LOCK = 'h2000;
  localparam bit [15:0] R_LLR_CLASS = 'h2004;
  localparam bit [15:0] R_LLR_DATA0 = 'h2008;
  localparam bit [15:0] R_LLR_DATA1 = 'h200C;
  localparam bit [15:0] R_LLR_SWAP = 'h2010;
  localparam bit [15:0] R_LLR_STATUS = 'h2014;
  localparam bit [15:0] R_LLR_READ_SELECT = 'h2020;
  localparam bit [15:0] R_LLR_READ0 = 'h2024;
  localparam bit [15:0] R_LLR_READ1 = 'h2028;
  localparam bit [15:0] R_RECIPE_VALID = 'h3000;
  localparam bit [15:0] R_RECIPE_SELECT = 'h3004;
  localparam bit [15:0] R_RECIPE_DATA = 'h3008;
  localparam bit [15:0] R_DIE_UNBLOCK = 'h3010;
  localparam bit [15:0] R_FLASH_CREDITS = 'h3014;
  localparam bit [15:0] R_LATE_RESPONSES = 'h3018;
  localparam bit [15:0] R_TIMEOUTS = 'h301C;
  localparam bit [15:0] R_MISCORRECTIONS = 'h3020;
  localparam bit [15:0] R_BLOCKED_DIES = 'h3024;
  localparam bit [15:0] R_DIE_CLASS = 'h3200;
  localparam bit [15:0] R_CAL_CTRL = 'h4000;
  localparam bit [15:0] R_DROPPED_PACKETS = 'h5000;
  localparam bit [15:0] R_SHORT_PACKETS = 'h5004;
  localparam bit [15:0] R_LONG_PACKETS = 'h5008;
  localparam bit [15:0] R_SLOTS_FREE = 'h500C;

  localparam int IRQ_COMPLETION = 1;
  localparam int IRQ_FETCH_ERROR = 2;
  localparam int IRQ_COMPLETION_ERROR = 4;
  localparam int IRQ_CODE_COMMIT = 8;

  localparam int ID_VALUE = 'h4B530100;
  localparam int RESP_OKAY = 0;
  localparam int RESP_EXOKAY = 1;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;
  localparam int AXI_DESCRIPTOR = 0;
  localparam int AXI_COMPLETION = 1;
  localparam int AXI_DATA = 2;

  // build of the device under test
  typedef struct {
    string name;
    int cores;
    int tags;
    int ports;
    int slots;
    int credits;
    bit shipped;
  } build_t;

  // run-wide error count, every check reports through it
  int unsigned error_count = 0;
  longint unsigned cycle = 0;

  function automatic void tb_error(string text);
    error_count++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // mapper loads and calibration reads, as the probes of ks_load_probe.sv see them
  typedef struct {
    longint unsigned start;
    longint unsigned start_clock;
    longint unsigned first_read;
    longint unsigned finish;
    longint unsigned cycles;
    int slot;
    int columns;
    longint unsigned reads[$];
  } load_record_t;

  typedef struct {
    longint unsigned time_seen;
    int slot;
    int column;
  } cal_read_t;

  load_record_t load_records[$];
  cal_read_t cal_reads[$];
  longint unsigned probe_period;

  // slot releases after loads, from ks_slot_probe
  int slot_releases = 0;
  int slot_returns = 0;
  int slot_return_longest = 0;

  // Antecedents of the completion checkers of ks_status_bind.sv, one counter each. The first five
  // count decided completions, in the order of DECIDED_STATUS. The netlist simulation binds no
  // checker and leaves status_checkers_bound clear.
  typedef enum int {
    CHECK_DECIDED_CORRECTED,
    CHECK_DECIDED_CORRECTED_SINGLE,
    CHECK_DECIDED_ERASED,
    CHECK_DECIDED_UNCORRECTABLE,
    CHECK_DECIDED_HOST_ERROR,
    CHECK_PASS_RESULT,
    CHECK_CORRECTED_RESULT,
    CHECK_MISCORRECTED_RESULT,
    CHECK_CONVERGED_STOP
  } status_check_e;

  localparam int DECIDED_STATUSES = 5;
  localparam int DECIDED_STATUS[DECIDED_STATUSES] = '{
      ST_CORRECTED,
      ST_CORRECTED_SINGLE,
      ST_ERASED,
      ST_UNCORRECTABLE,
      ST_HOST_ERROR
  };

  bit status_checkers_bound = 0;
  int unsigned status_checks[status_check_e];

  function automatic void count_status_check(status_check_e check);
    if (status_checks.exists(check)) status_checks[check]++;
    else status_checks[check] = 1;
  endfunction

  function automatic int unsigned status_check_count(status_check_e check);
    return status_checks.exists(check) ? status_checks[check] : 0;
  endfunction

  // soft-buffer read latency L of the interface specification (section "Soft-buffer reads")
  localparam int READ_LATENCY = 8;

  // Last take of a load's reads by the read rule of that section. Each read is taken in the first
  // cycle after both its acceptance and the take before it that does not follow a cycle with a
  // calibration read. The word of a take reaches the core L + 1 cycles later, and the load ends
  // one cycle after its last word.
  function automatic longint unsigned load_last_take(load_record_t load, ref bit presented[longint unsigned]);
    longint unsigned taken = 0;
    foreach (load.reads[i]) begin
      taken = (load.reads[i] > taken ? load.reads[i] : taken) + probe_period;
      while (presented.exists(taken - probe_period)) taken += probe_period;
    end
    return taken;
  endfunction

  typedef class ks_scoreboard;
  typedef class ks_flash_backend;
  typedef class ks_job;
  typedef class ks_window_judge;
  typedef class ks_track_scoreboard;

  `include "ks_random.svh"
  `include "ks_job.svh"
  `include "ks_host_memory.svh"
  `include "ks_flash_backend.svh"
  `include "ks_firmware.svh"
  `include "ks_cal_scoreboard.svh"
  `include "ks_track_scoreboard.svh"
  `include "ks_scoreboard.svh"
  `include "ks_env.svh"
  `include "ks_tests_cal.svh"
  `include "ks_tests_order.svh"
  `include "ks_tests_track.svh"
  `include "ks_tests.svh"
  `include "ks_tests_load.svh"
  `include "ks_tests_backpressure.svh"
  `include "ks_tests_rings.svh"
  `include "ks_tests_channel.svh"
  `include "ks_tests_largest.svh"
  `include "ks_tests_rules.svh"

endpackage
