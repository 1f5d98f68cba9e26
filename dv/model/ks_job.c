#include <stdlib.h>
#include <string.h>

#include "ks_frame.h"

/* registers */

/* reset values, in the order of the KS_REG_ selectors */
static const int register_defaults[KS_REG_COUNT] = {368, 1900, 160, 256, 320, 32, 8, 4096, 6, 0};

static int registers[KS_REG_COUNT];
static int registers_ready = 0;

int ks_reg_defaults(void) {
  memcpy(registers, register_defaults, sizeof(registers));
  registers_ready = 1;
  return 0;
}

static void registers_init(void) {
  if (!registers_ready) ks_reg_defaults();
}

int ks_reg_set(int which, int value) {
  registers_init();
  if (which < 0 || which >= KS_REG_COUNT) return -1;
  registers[which] = value;
  return 0;
}

int ks_reg_get(int which) {
  registers_init();
  if (which < 0 || which >= KS_REG_COUNT) return -1;
  return registers[which];
}

int ks_budget(int descriptor_iterations) {
  registers_init();
  if (descriptor_iterations == 0) return registers[KS_REG_ITER_DEFAULT];
  if (descriptor_iterations > registers[KS_REG_ITER_MAX]) return registers[KS_REG_ITER_MAX];
  return descriptor_iterations;
}

/* replica classification */

int ks_classify(int delivered_a, int delivered_b, int zero_count_a, int zero_count_b, int syndrome_a,
                int syndrome_b) {
  registers_init();
  int delivered[2] = {delivered_a != 0, delivered_b != 0};
  int zeros[2] = {zero_count_a, zero_count_b};
  int syndrome[2] = {syndrome_a, syndrome_b};
  int erased[2];
  int remaining[2];
  int weight[2] = {0, 0};
  int result = 0;

  for (int r = 0; r < 2; r++) erased[r] = delivered[r] && zeros[r] <= registers[KS_REG_ERASED_THRESHOLD];
  if (erased[0] && erased[1]) return KS_CL_ERASED_JOB | KS_CL_NO_DECODE | KS_CL_ERASED_A | KS_CL_ERASED_B;

  for (int r = 0; r < 2; r++) remaining[r] = delivered[r] && !erased[r];
  if (erased[0]) result |= KS_CL_ERASED_A;
  if (erased[1]) result |= KS_CL_ERASED_B;

  if (remaining[0] && remaining[1]) {
    int lower = syndrome[0] < syndrome[1] ? syndrome[0] : syndrome[1];
    for (int r = 0; r < 2; r++) {
      int d = syndrome[r] - lower;
      if (d <= registers[KS_REG_WEIGHT_THRESHOLD1]) weight[r] = 3;
      else if (d <= registers[KS_REG_WEIGHT_THRESHOLD2]) weight[r] = 2;
      else if (d <= registers[KS_REG_WEIGHT_THRESHOLD3]) weight[r] = 1;
    }
  } else {
    for (int r = 0; r < 2; r++)
      if (remaining[r] && syndrome[r] <= registers[KS_REG_GARBAGE_THRESHOLD]) weight[r] = 3;
  }

  result |= weight[0] | (weight[1] << 2);
  if (!weight[0] && !weight[1]) result |= KS_CL_NO_DECODE;
  return result;
}

/* die classes */

static uint8_t die_class_map[256][256];

int ks_die_class_set(int channel, int die, int die_class) {
  if (channel < 0 || channel > 255 || die < 0 || die > 255) return -1;
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return -1;
  die_class_map[channel][die] = (uint8_t)die_class;
  return 0;
}

int ks_die_class_get(int channel, int die) {
  if (channel < 0 || channel > 255 || die < 0 || die > 255) return -1;
  return die_class_map[channel][die];
}

/* jobs */

typedef struct {
  int code_slot;
  int frame;
  int max_passes;
  int budget;
  int die_class[2];
  int done;
  int status;
  int passes;
  int iterations;
  int syndrome[2];
  int zeros[2];
  int weight[2];
  int excluded;
  int flags;
  int cause;
  int converged;
  uint8_t *data;
  int data_bytes;
} job_t;

static job_t **jobs = NULL;
static int job_capacity = 0;

static job_t *job_get(int handle) {
  if (handle < 0 || handle >= job_capacity) return NULL;
  return jobs[handle];
}

int ks_job_new(int code_slot, int frame_handle, int max_passes, int descriptor_iterations) {
  ks_code_t *code = ks_code_get(code_slot);
  ks_frame_t *frame = ks_frame_get(frame_handle);
  if (!code || !frame) return -1;

  int handle = 0;
  while (handle < job_capacity && jobs[handle]) handle++;
  if (handle == job_capacity) {
    int capacity = job_capacity ? job_capacity * 2 : 64;
    job_t **grown = (job_t **)realloc(jobs, sizeof(*jobs) * (size_t)capacity);
    if (!grown) return -1;
    for (int h = job_capacity; h < capacity; h++) grown[h] = NULL;
    jobs = grown;
    job_capacity = capacity;
  }
  job_t *job = (job_t *)calloc(1, sizeof(*job));
  if (!job) return -1;
  jobs[handle] = job;

  job->code_slot = code_slot;
  job->frame = frame_handle;
  job->max_passes = max_passes;
  job->budget = ks_budget(descriptor_iterations);
  for (int r = 0; r < 2; r++)
    job->die_class[r] = ks_die_class_get(frame->locator[r][0] & 0xFF, frame->locator[r][1] & 0xFF);

  /* descriptor checks that the model can see, in the order of their causes */
  int (*locator)[4] = frame->locator;
  if (!code->valid || code->nb * code->z != frame->n)
    job->cause = KS_CAUSE_CODE;
  else if (max_passes < 1 || max_passes > KS_MAX_PASSES)
    job->cause = KS_CAUSE_PASSES;
  else if (locator[0][0] > 15 || locator[1][0] > 15 || locator[0][1] > 7 || locator[1][1] > 7)
    job->cause = KS_CAUSE_LOCATOR;
  else if (locator[0][0] == locator[1][0])
    job->cause = KS_CAUSE_SAME_CHANNEL;
  if (job->cause) {
    job->done = 1;
    job->status = KS_ST_REJECTED;
  }
  return handle;
}

int ks_job_pass(int handle, int outcome_a, int outcome_b) {
  job_t *job = job_get(handle);
  if (!job || job->done) return -1;
  ks_frame_t *frame = ks_frame_get(job->frame);
  if (!frame) return -1;
  int outcome[2] = {outcome_a, outcome_b};
  int zeros[2] = {0, 0};

  job->passes++;
  for (int r = 0; r < 2; r++) {
    job->syndrome[r] = 0;
    zeros[r] = 0;
    if (outcome[r] == KS_OUT_DELIVERED) {
      zeros[r] = ks_frame_zero_count(job->frame, r);
      job->syndrome[r] = ks_frame_syndrome_weight(job->frame, r);
    } else if (outcome[r] == KS_OUT_TIMEOUT) {
      job->flags |= r ? KS_FL_TIMEOUT_B : KS_FL_TIMEOUT_A;
    } else if (outcome[r] == KS_OUT_SHORT || outcome[r] == KS_OUT_LONG) {
      job->flags |= r ? KS_FL_PACKET_B : KS_FL_PACKET_A;
    } else if (outcome[r] == KS_OUT_SENSE_FAIL) {
      job->flags |= r ? KS_FL_SENSE_FAIL_B : KS_FL_SENSE_FAIL_A;
    } else if (outcome[r] == KS_OUT_BLOCKED) {
      job->flags |= r ? KS_FL_BLOCKED_B : KS_FL_BLOCKED_A;
    }
    job->zeros[r] = zeros[r];
  }

  int verdict = ks_classify(outcome[0] == KS_OUT_DELIVERED, outcome[1] == KS_OUT_DELIVERED, zeros[0],
                            zeros[1], job->syndrome[0], job->syndrome[1]);
  if (verdict & KS_CL_ERASED_A) job->flags |= KS_FL_ERASED_A;
  if (verdict & KS_CL_ERASED_B) job->flags |= KS_FL_ERASED_B;
  job->weight[0] = KS_CL_WEIGHT_A(verdict);
  job->weight[1] = KS_CL_WEIGHT_B(verdict);
  job->excluded = (job->weight[0] ? 0 : KS_EX_A) | (job->weight[1] ? 0 : KS_EX_B);
  for (int r = 0; r < 2; r++) {
    int erased = verdict & (r ? KS_CL_ERASED_B : KS_CL_ERASED_A);
    if (outcome[r] == KS_OUT_DELIVERED && !erased && !job->weight[r])
      job->flags |= r ? KS_FL_GARBAGE_B : KS_FL_GARBAGE_A;
  }

  if (verdict & KS_CL_ERASED_JOB) {
    job->excluded = 0;
    job->done = 1;
    job->status = KS_ST_ERASED;
    return 1;
  }

  int corrected = 0;
  if (!(verdict & KS_CL_NO_DECODE)) {
    ks_frame_merge(job->frame, job->die_class[0], job->weight[0], job->die_class[1], job->weight[1]);
    job->converged = ks_decode(job->code_slot, job->frame, job->budget);
    job->iterations = frame->iterations;
    int crc_ok = ks_dec_crc_ok(job->frame);
    if (job->converged && crc_ok) corrected = 1;
    if (job->converged && !crc_ok) job->flags |= KS_FL_CRC_FAIL;
  }

  if (corrected) {
    job->done = 1;
    job->status = job->excluded ? KS_ST_CORRECTED_SINGLE : KS_ST_CORRECTED;
    job->data_bytes = frame->k / 8;
    free(job->data);
    job->data = (uint8_t *)malloc((size_t)job->data_bytes);
    for (int b = 0; b < job->data_bytes; b++) job->data[b] = (uint8_t)ks_frame_data_byte_of(frame->decoded, b);
    return 1;
  }
  if (job->passes >= job->max_passes) {
    job->done = 1;
    job->status = KS_ST_UNCORRECTABLE;
    return 1;
  }
  return 0;
}

int ks_job_host_error(int handle) {
  job_t *job = job_get(handle);
  if (!job) return -1;
  job->done = 1;
  job->status = KS_ST_HOST_ERROR;
  job->data_bytes = 0;
  return 0;
}

int ks_job_field(int handle, int which) {
  job_t *job = job_get(handle);
  if (!job) return -1;
  switch (which) {
    case KS_JF_DONE: return job->done;
    case KS_JF_STATUS: return job->status;
    case KS_JF_PASSES: return job->passes;
    case KS_JF_ITERATIONS: return job->iterations;
    case KS_JF_SYNDROME_A: return job->syndrome[0];
    case KS_JF_SYNDROME_B: return job->syndrome[1];
    case KS_JF_EXCLUDED: return job->excluded;
    case KS_JF_FLAGS: return job->flags;
    case KS_JF_DMA_BYTES: return job->data_bytes;
    case KS_JF_WEIGHT_A: return job->weight[0];
    case KS_JF_WEIGHT_B: return job->weight[1];
    case KS_JF_CONVERGED: return job->converged;
    case KS_JF_DIE_CLASS_A: return job->die_class[0];
    case KS_JF_DIE_CLASS_B: return job->die_class[1];
    case KS_JF_ZERO_A: return job->zeros[0];
    case KS_JF_ZERO_B: return job->zeros[1];
    case KS_JF_CAUSE: return job->cause;
    default: return -1;
  }
}

int ks_job_dma_byte(int handle, int index) {
  job_t *job = job_get(handle);
  if (!job || index < 0 || index >= job->data_bytes) return -1;
  return job->data[index];
}

int ks_job_free(int handle) {
  job_t *job = job_get(handle);
  if (!job) return -1;
  free(job->data);
  free(job);
  jobs[handle] = NULL;
  return 0;
}

/* calibration */

#define CAL_SATURATED 0xFFFFFFFFu
#define TRACK_SATURATED 0xFFFFFFu
#define TRACK_UNSET (-1000)

static uint32_t cal_counts[KS_DIE_CLASSES][8][2];
static uint32_t cal_frames;
static uint32_t cal_frames_since;

/* frames whose CRC passes while a derivation holds the tables wait here for its end, each with
   its own counts, because the pattern-count rule and the tracking additions are applied when the
   frame is added and not when it was corrected */
typedef struct {
  int tracked;
  int classes[2];
  int weights[2];
  int records[2];
  uint32_t counts[2][8][2];
} cal_frame_t;

static cal_frame_t *cal_held;
static int cal_held_frames;
static int cal_held_size;

enum { CAL_IDLE, CAL_WAITING, CAL_HOLDING };
static int cal_phase;

/* tracking */
static int track_enable;
static int track_offsets[KS_DIE_CLASSES];
static uint32_t track_lows[KS_DIE_CLASSES];
static uint32_t track_highs[KS_DIE_CLASSES];
static int track_anchors[KS_DIE_CLASSES];
static int track_pending_moves[KS_DIE_CLASSES];
static uint32_t track_move_count;
static int track_min_count = 4096;
static int track_gain = 16;
static int track_dead_band = 2;
static int track_step_max = 16;
static int track_limit = 64;

static uint32_t cal_add(uint32_t count, uint32_t value) {
  uint32_t sum = count + value;
  return sum < count ? CAL_SATURATED : sum;
}

static uint32_t track_add(uint32_t count, uint32_t value) {
  uint64_t sum = (uint64_t)count + value;
  return sum > TRACK_SATURATED ? TRACK_SATURATED : (uint32_t)sum;
}

static int signed8(int value) { return (int8_t)(value & 0xFF); }

static void cal_add_frames(uint32_t frames) {
  cal_frames = cal_add(cal_frames, frames);
  cal_frames_since = cal_frames_since + frames > 0xFFFFu ? 0xFFFFu : cal_frames_since + frames;
}

int ks_cal_clear(void) {
  memset(cal_counts, 0, sizeof(cal_counts));
  cal_frames = 0;
  cal_frames_since = 0;
  ks_track_clear();
  return 0;
}

int ks_cal_reset(void) {
  ks_cal_clear();
  cal_held_frames = 0;
  cal_phase = CAL_IDLE;
  ks_track_reset();
  return 0;
}

unsigned int ks_cal_count(int die_class, int pattern, int bit) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES || pattern < 0 || pattern > 7 || bit < 0 || bit > 1)
    return 0;
  return cal_counts[die_class][pattern][bit];
}

int ks_cal_count_set(int die_class, int pattern, int bit, unsigned int value) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES || pattern < 0 || pattern > 7 || bit < 0 || bit > 1)
    return -1;
  cal_counts[die_class][pattern][bit] = value;
  return 0;
}

unsigned int ks_cal_frames(void) { return cal_frames; }

unsigned int ks_cal_frames_since(void) { return cal_frames_since; }

int ks_cal_busy(void) { return cal_phase != CAL_IDLE; }

int ks_cal_holding(void) { return cal_phase == CAL_HOLDING; }

unsigned int ks_cal_held_frames(void) { return (unsigned int)cal_held_frames; }

static int cal_threshold_reached(void) {
  uint32_t threshold = (uint32_t)registers[KS_REG_CAL_FRAME_THRESHOLD] & 0xFFFFu;
  return threshold && cal_frames_since >= threshold;
}

/* tracking arithmetic */

int ks_track_log8(unsigned int x) { return ks_cal_log2(x); }

int ks_track_step(unsigned int low, unsigned int high, int gain, int dead_band, int step_max) {
  if (low == 0) return -step_max;
  if (high == 0) return step_max;

  int difference = ks_track_log8(low) - ks_track_log8(high);
  int magnitude = difference < 0 ? -difference : difference;
  if (magnitude <= dead_band) return 0;

  magnitude = (magnitude * gain) >> 5;
  if (magnitude > step_max) magnitude = step_max;
  return difference < 0 ? -magnitude : magnitude;
}

int ks_track_new_offset(int anchor, int step, int limit) {
  long offset = (long)anchor - step;
  if (offset > limit) offset = limit;
  if (offset < -limit) offset = -limit;
  return (int)offset;
}

int ks_sat8(int x) { return x > 127 ? 127 : x < -128 ? -128 : x; }

int ks_sense_offsets(int entry, int pass, int enable, int tracked) {
  int offset = signed8(tracked);
  if (!enable) return pass == 0 ? 0 : entry & 0xFFFFFF;
  if (pass == 0) return (offset & 0xFF) * 0x010101;
  if (!((entry >> 24) & 1)) return entry & 0xFFFFFF;

  int offsets = 0;
  for (int lsb = 0; lsb < 24; lsb += 8) offsets |= (ks_sat8(signed8(entry >> lsb) + offset) & 0xFF) << lsb;
  return offsets;
}

int ks_sense_record(int offsets) {
  int hard = (offsets >> 16) & 0xFF;
  int level = hard == ((offsets >> 8) & 0xFF) && hard == (offsets & 0xFF);
  return (level << 8) | hard;
}

/* tracking state */

static void track_forget(int die_class) {
  track_lows[die_class] = 0;
  track_highs[die_class] = 0;
  track_anchors[die_class] = TRACK_UNSET;
  track_pending_moves[die_class] = 0;
}

int ks_track_reset(void) {
  track_enable = 0;
  memset(track_offsets, 0, sizeof(track_offsets));
  for (int c = 0; c < KS_DIE_CLASSES; c++) track_forget(c);
  track_move_count = 0;
  return ks_track_params(4096, 16, 2, 16, 64);
}

int ks_track_params(int min_count, int gain, int dead_band, int step_max, int limit) {
  track_min_count = min_count & 0xFFFFFF;
  if (track_min_count == 0) track_min_count = 1;
  track_gain = gain & 0xFF;
  track_dead_band = dead_band & 0xFF;
  track_step_max = step_max & 0x7F;
  track_limit = limit & 0x7F;
  return 0;
}

int ks_track_enable(int enable) {
  track_enable = enable & 1;
  if (!track_enable) memset(track_pending_moves, 0, sizeof(track_pending_moves));
  return 0;
}

int ks_track_write_offset(int die_class, int value) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return -1;
  track_offsets[die_class] = signed8(value);
  track_forget(die_class);
  return 0;
}

int ks_track_clear(void) {
  for (int c = 0; c < KS_DIE_CLASSES; c++) track_forget(c);
  return 0;
}

int ks_track_pending(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return 0;
  return track_pending_moves[die_class];
}

int ks_track_offset(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return 0;
  return track_offsets[die_class];
}

unsigned int ks_track_low(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return 0;
  return track_lows[die_class];
}

unsigned int ks_track_high(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return 0;
  return track_highs[die_class];
}

int ks_track_anchor(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return TRACK_UNSET;
  return track_anchors[die_class];
}

unsigned int ks_track_moves(void) { return track_move_count; }

int ks_track_set(int die_class, unsigned int low, unsigned int high, int anchor) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return -1;
  track_lows[die_class] = low & TRACK_SATURATED;
  track_highs[die_class] = high & TRACK_SATURATED;
  track_anchors[die_class] = anchor == TRACK_UNSET ? TRACK_UNSET : signed8(anchor);
  return 0;
}

int ks_track_enabled(void) { return track_enable; }

int ks_track_decision(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES || track_anchors[die_class] == TRACK_UNSET) return TRACK_UNSET;
  int step = ks_track_step(track_lows[die_class], track_highs[die_class], track_gain, track_dead_band,
                           track_step_max);
  return ks_track_new_offset(track_anchors[die_class], step, track_limit);
}

/* a move that changes T cannot finish while a derivation is in progress, since it waits for the
   tables, so the caller serves it after ks_cal_derive_end */
int ks_track_move(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES || !track_pending_moves[die_class]) return -1;
  int offset = ks_track_decision(die_class);
  if (offset == track_offsets[die_class]) {
    track_forget(die_class);
    return 0;
  }
  if (cal_phase != CAL_IDLE) return -1;

  ks_llr_table_default(die_class);
  track_offsets[die_class] = offset;
  memset(cal_counts[die_class], 0, sizeof(cal_counts[die_class]));
  track_forget(die_class);
  track_move_count++;
  return 1;
}

/* frame addition */

static int cal_frame_of(cal_frame_t *entry, int code_slot, int handle, int tracked, const int classes[2],
                        const int weights[2], const int records[2]) {
  registers_init();
  ks_code_t *code = ks_code_get(code_slot);
  ks_frame_t *frame = ks_frame_get(handle);
  if (!code || !code->valid || !frame || !frame->decoded_valid) return -1;
  int information_bits = (code->nb - code->mb) * code->z;
  if (information_bits > frame->n) return -1;
  for (int r = 0; r < 2; r++)
    if (weights[r] && (classes[r] < 0 || classes[r] >= KS_DIE_CLASSES)) return -1;

  memset(entry, 0, sizeof(*entry));
  entry->tracked = tracked;
  for (int r = 0; r < 2; r++) {
    entry->classes[r] = classes[r];
    entry->weights[r] = weights[r];
    entry->records[r] = records[r];
    if (!weights[r]) continue;
    for (int bit = 0; bit < information_bits; bit++)
      entry->counts[r][ks_frame_pattern_of(frame, r, bit)][frame->decoded[bit] & 1]++;
  }
  return 0;
}

static int record_level(int record) { return (record >> 8) & 1; }

static void cal_add_frame(const cal_frame_t *entry) {
  int tracking = entry->tracked && track_enable;
  int pending[KS_DIE_CLASSES];
  int added[KS_DIE_CLASSES] = {0};
  memcpy(pending, track_pending_moves, sizeof(pending));

  /* pattern counts */
  for (int r = 0; r < 2; r++) {
    int c = entry->classes[r];
    if (!entry->weights[r]) continue;
    if (tracking && !(record_level(entry->records[r]) && signed8(entry->records[r]) == track_offsets[c])) continue;
    for (int p = 0; p < 8; p++)
      for (int b = 0; b < 2; b++) cal_counts[c][p][b] = cal_add(cal_counts[c][p][b], entry->counts[r][p][b]);
  }

  /* tracking counts, A before B */
  if (!tracking) return;
  for (int r = 0; r < 2; r++) {
    int c = entry->classes[r];
    int hard = signed8(entry->records[r]);
    if (!entry->weights[r] || !record_level(entry->records[r]) || pending[c]) continue;
    if (track_anchors[c] == TRACK_UNSET) track_anchors[c] = hard;
    if (hard != track_anchors[c]) continue;
    track_lows[c] = track_add(track_lows[c], entry->counts[r][5][0] + entry->counts[r][2][1]);
    track_highs[c] = track_add(track_highs[c], entry->counts[r][4][1] + entry->counts[r][3][0]);
    added[c] = 1;
  }

  /* move decisions */
  for (int c = 0; c < KS_DIE_CLASSES; c++)
    if (added[c] && (uint64_t)track_lows[c] + track_highs[c] >= (uint64_t)track_min_count)
      track_pending_moves[c] = 1;
}

static int cal_count(int tracked, int code_slot, int handle, const int classes[2], const int weights[2],
                     const int records[2]) {
  cal_frame_t entry;
  if (cal_frame_of(&entry, code_slot, handle, tracked, classes, weights, records)) return -1;

  if (cal_phase == CAL_HOLDING) {
    if (cal_held_frames == cal_held_size) {
      int size = cal_held_size ? 2 * cal_held_size : 8;
      cal_frame_t *held = (cal_frame_t *)realloc(cal_held, (size_t)size * sizeof(*held));
      if (!held) return -1;
      cal_held = held;
      cal_held_size = size;
    }
    cal_held[cal_held_frames++] = entry;
    return 0;
  }
  cal_add_frame(&entry);
  cal_add_frames(1);
  if (cal_phase == CAL_IDLE && cal_threshold_reached()) return ks_cal_derive_start();
  return 0;
}

int ks_cal_count_frame_tracked(int code_slot, int handle, int class_a, int weight_a, int record_a, int class_b,
                               int weight_b, int record_b) {
  int classes[2] = {class_a, class_b};
  int weights[2] = {weight_a, weight_b};
  int records[2] = {record_a, record_b};
  return cal_count(1, code_slot, handle, classes, weights, records);
}

/* release 1.0's call counts as if tracking were disabled, whatever the enable */
int ks_cal_count_frame(int code_slot, int handle, int class_a, int weight_a, int class_b, int weight_b) {
  int classes[2] = {class_a, class_b};
  int weights[2] = {weight_a, weight_b};
  int records[2] = {0, 0};
  return cal_count(0, code_slot, handle, classes, weights, records);
}

/* the threshold is compared as a level in every cycle with no derivation in progress, so a write
   at or below the frames since the last derivation starts one at once */
int ks_cal_threshold_write(int value) {
  registers_init();
  registers[KS_REG_CAL_FRAME_THRESHOLD] = value & 0xFFFF;
  if (cal_phase == CAL_IDLE && cal_threshold_reached()) return ks_cal_derive_start();
  return 0;
}

int ks_cal_log2(unsigned int x) {
  if (x == 0) return -1;
  int e = 31;
  while (!((x >> e) & 1u)) e--;
  unsigned below = e >= 3 ? (x >> (e - 3)) & 7u : (x << (3 - e)) & 7u;
  return 8 * e + (int)below;
}

/* n + 1 of a saturated count is 2^32, one past what 32 bits hold */
static int cal_log2_plus_one(uint32_t count) {
  if (count == CAL_SATURATED) return 8 * 32;
  return ks_cal_log2(count + 1u);
}

int ks_cal_entry(unsigned int count0, unsigned int count1, int scale) {
  if (count0 == 0 && count1 == 0) return 0;
  if (count1 == 0) return 63;
  if (count0 == 0) return -63;

  int difference = cal_log2_plus_one(count0) - cal_log2_plus_one(count1);
  int magnitude = difference < 0 ? -difference : difference;
  magnitude = (magnitude * (scale & 0xFF) + 8) >> 4;
  if (magnitude > 63) magnitude = 63;
  return difference < 0 ? -magnitude : magnitude;
}

unsigned int ks_cal_total(int die_class) {
  if (die_class < 0 || die_class >= KS_DIE_CLASSES) return 0;
  uint32_t total = 0;
  for (int p = 0; p < 8; p++)
    for (int b = 0; b < 2; b++) {
      uint32_t sum = total + cal_counts[die_class][p][b];
      total = sum < total ? CAL_SATURATED : sum;
    }
  return total;
}

int ks_cal_derive_start(void) {
  if (cal_phase != CAL_IDLE) return 0;
  cal_phase = CAL_WAITING;
  cal_frames_since = 0;
  return 1;
}

unsigned int ks_cal_derive_tables(void) {
  registers_init();
  uint32_t minimum = (uint32_t)registers[KS_REG_CAL_MIN_COUNT];
  int scale = registers[KS_REG_CAL_SCALE] & 0xFF;
  uint32_t derived = 0;

  for (int c = 0; c < KS_DIE_CLASSES; c++) {
    if (ks_cal_total(c) < minimum) continue;
    for (int p = 0; p < 8; p++) ks_llr_table_set(c, p, ks_cal_entry(cal_counts[c][p][0], cal_counts[c][p][1], scale));
    derived |= 1u << c;
  }
  return derived;
}

unsigned int ks_cal_derive_take(void) {
  cal_phase = CAL_HOLDING;
  return ks_cal_derive_tables();
}

int ks_cal_derive_end(void) {
  if (cal_phase == CAL_IDLE) return -1;
  cal_phase = CAL_IDLE;
  for (int f = 0; f < cal_held_frames; f++) cal_add_frame(&cal_held[f]);
  cal_add_frames((uint32_t)cal_held_frames);
  cal_held_frames = 0;
  return cal_threshold_reached() ? ks_cal_derive_start() : 0;
}

unsigned int ks_cal_derive(void) {
  unsigned int derived;
  ks_cal_derive_start();
  derived = ks_cal_derive_take();
  ks_cal_derive_end();
  return derived;
}
