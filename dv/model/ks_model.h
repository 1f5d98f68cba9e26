#ifndef KS_MODEL_H
#define KS_MODEL_H

/*
 * Every function takes and returns int, unsigned int or const char *, so it
 * can be imported over DPI-C as declared. Handles are small non-negative
 * ints and a negative return is an error. Replica 0 is A and 1 is B. Word i
 * of a plane, codeword or decoded word holds bits 32i to 32i + 31, bit n in
 * position n mod 32. Every random draw comes from an explicit seed.
 */

#ifdef __cplusplus
extern "C" {
#endif

/* limits */
#define KS_CODE_SLOTS 8
#define KS_MAX_Z 256
#define KS_MAX_MB 16
#define KS_MAX_NB 160
#define KS_MAX_E 640
#define KS_MAX_N (KS_MAX_NB * KS_MAX_Z)
#define KS_DIE_CLASSES 32
#define KS_MAX_PASSES 8

/* code image addresses */
#define KS_IMG_PARAM 0x000
#define KS_IMG_COUNT 0x001
#define KS_IMG_COLUMN_VIEW 0x400
#define KS_IMG_SCHEDULE 0x800

/* ks_code_param selectors */
#define KS_P_VALID 0
#define KS_P_Z 1
#define KS_P_MB 2
#define KS_P_NB 3
#define KS_P_E 4
#define KS_P_N 5
#define KS_P_K 6
#define KS_P_DATA_BYTES 7
#define KS_P_MAX_ROW_DEGREE 8
#define KS_P_MAX_COL_DEGREE 9
#define KS_P_ENCODABLE 10

/* ks_code_make_test kinds, OR KS_TEST_Z256 to get Z = 256 instead of 128 */
#define KS_TEST_SMALL 0
#define KS_TEST_TRIPLE_LAYER 1
#define KS_TEST_MB2 2
#define KS_TEST_MIXED_DEGREE 3
#define KS_TEST_COL_DEGREE16 4
#define KS_TEST_RANDOM 5
#define KS_TEST_LARGEST 6
#define KS_TEST_OVERLAP 7
#define KS_TEST_Z256 0x100
/* OR KS_TEST_ADVERSE to make each layer read first the columns the layer before it writes last */
#define KS_TEST_ADVERSE 0x200

/* ks_code_commit results, as CODE_STATUS reports them */
#define KS_COMMIT_OK 0
#define KS_COMMIT_Z 1
#define KS_COMMIT_MB 2
#define KS_COMMIT_NB 3
#define KS_COMMIT_COUNT 4
#define KS_COMMIT_COLUMN 5
#define KS_COMMIT_LAYER 6
#define KS_COMMIT_SHIFT 7
#define KS_COMMIT_INDEX 8
#define KS_COMMIT_FILE 15

/* code slots, 0 on success or a KS_COMMIT_ result */
int ks_code_load_default(int slot);
int ks_code_load_file(int slot, const char *path);
int ks_code_make_test(int slot, int kind, int seed);
int ks_code_clear(int slot);
int ks_code_image_set(int slot, int address, unsigned int value);
int ks_code_commit(int slot);
int ks_code_param(int slot, int which);
unsigned int ks_code_image_word(int slot, int address);
int ks_code_write_file(int slot, const char *path, const char *first_line);
int ks_code_four_cycles(int slot);
int ks_code_views_agree(int slot);

/* channel kinds for ks_frame_read */
#define KS_CH_AWGN 0
#define KS_CH_TLC 1
#define KS_CH_BURST 2
#define KS_CH_ERASED 3
#define KS_CH_MISDIRECTED 4
#define KS_CH_CLEAN 5

/* ks_channel_set selectors */
#define KS_CFG_STROBE_DELTA 0
#define KS_CFG_TLC_SIGMA_RATIO 1
#define KS_CFG_TLC_DRIFT 2
#define KS_CFG_BURST_START 3
#define KS_CFG_BURST_LENGTH 4
#define KS_CFG_ERASED_ZEROS 5
#define KS_CFG_RATE_IN_SNR 6
#define KS_CFG_OFFSET_STEP 7

/* planes */
#define KS_PLANE_HARD 0
#define KS_PLANE_STROBE1 1
#define KS_PLANE_STROBE2 2

int ks_channel_set(int which, int value);
int ks_channel_get(int which);

/* frames, planes as delivered (scrambled with the locator of the replica) */
int ks_frame_new(int code_slot, int channel_kind, int snr_mdb, unsigned int seed);
int ks_frame_new_data(int code_slot, unsigned int seed);
int ks_frame_set_data_byte(int handle, int index, int value);
int ks_frame_encode(int handle);
int ks_frame_free(int handle);
void ks_frame_free_all(void);
int ks_frame_locator(int handle, int replica, int channel, int die, int block, int page);
int ks_frame_locator_field(int handle, int replica, int field);
int ks_frame_read(int handle, int replica, int channel_kind, int snr_mdb, int offsets,
                  unsigned int seed);
int ks_frame_set_plane_word(int handle, int replica, int plane, int word_index,
                            unsigned int value);
unsigned int ks_frame_plane_word(int handle, int replica, int plane, int word_index);
int ks_frame_data_byte(int handle, int index);
unsigned int ks_frame_codeword_word(int handle, int word_index);
int ks_frame_pattern(int handle, int replica, int bit_index);
int ks_frame_zero_count(int handle, int replica);
int ks_frame_syndrome_weight(int handle, int replica);
int ks_frame_bit_errors(int handle, int replica);

/* llr tables and replica weights */
int ks_llr_table_set(int die_class, int pattern, int value);
int ks_llr_table_get(int die_class, int pattern);
int ks_llr_table_default(int die_class);
int ks_llr_default_entry(int pattern);
int ks_weighted(int entry, int weight_code);
int ks_merge(int entry_a, int weight_a, int entry_b, int weight_b);
int ks_frame_merge(int handle, int class_a, int weight_a, int class_b, int weight_b);
int ks_frame_set_llr(int handle, int bit_index, int value);
int ks_frame_llr(int handle, int bit_index);

/* classification registers */
#define KS_REG_ERASED_THRESHOLD 0
#define KS_REG_GARBAGE_THRESHOLD 1
#define KS_REG_WEIGHT_THRESHOLD1 2
#define KS_REG_WEIGHT_THRESHOLD2 3
#define KS_REG_WEIGHT_THRESHOLD3 4
#define KS_REG_ITER_MAX 5
#define KS_REG_ITER_DEFAULT 6
#define KS_REG_CAL_MIN_COUNT 7
#define KS_REG_CAL_SCALE 8
#define KS_REG_CAL_FRAME_THRESHOLD 9
#define KS_REG_COUNT 10

int ks_reg_set(int which, int value);
int ks_reg_get(int which);
int ks_reg_defaults(void);

/* ks_classify result fields */
#define KS_CL_WEIGHT_A(r) ((r) & 3)
#define KS_CL_WEIGHT_B(r) (((r) >> 2) & 3)
#define KS_CL_ERASED_JOB 0x10
#define KS_CL_NO_DECODE 0x20
#define KS_CL_ERASED_A 0x40
#define KS_CL_ERASED_B 0x80

int ks_classify(int delivered_a, int delivered_b, int zero_count_a, int zero_count_b,
                int syndrome_a, int syndrome_b);
int ks_budget(int descriptor_iterations);

/* decoder, returns 1 when converged and keeps its results in the frame */
int ks_decode(int code_slot, int handle, int budget);
int ks_dec_converged(int handle);
int ks_dec_layers(int handle);
int ks_dec_iterations(int handle);
unsigned int ks_dec_word(int handle, int word_index);

/* ks_dec_trace selectors, for layer step s of the last ks_decode (s = 0 is the first processed) */
#define KS_TR_LAYER 0
#define KS_TR_PARITY_LANES 1
#define KS_TR_FLIPS 2

int ks_dec_trace(int step, int which);
int ks_dec_trace_parity(int step, int lane);
int ks_dec_posterior(int handle, int bit_index);
int ks_dec_data_byte(int handle, int index);
int ks_dec_crc_ok(int handle);
int ks_dec_bit_errors(int handle);

/* crc-32c */
unsigned int ks_crc32c_byte(unsigned int crc, int byte);
unsigned int ks_crc32c_string(const char *text);
unsigned int ks_crc32c_frame(int handle);

/* completion status codes */
#define KS_ST_CORRECTED 0
#define KS_ST_CORRECTED_SINGLE 1
#define KS_ST_ERASED 2
#define KS_ST_UNCORRECTABLE 3
#define KS_ST_REJECTED 4
#define KS_ST_HOST_ERROR 5

/* replica outcome of a pass */
#define KS_OUT_DELIVERED 0
#define KS_OUT_SENSE_FAIL 1
#define KS_OUT_TIMEOUT 2
#define KS_OUT_SHORT 3
#define KS_OUT_LONG 4
#define KS_OUT_BLOCKED 5

/* completion flags */
#define KS_FL_TIMEOUT_A 0x0001
#define KS_FL_TIMEOUT_B 0x0002
#define KS_FL_PACKET_A 0x0004
#define KS_FL_PACKET_B 0x0008
#define KS_FL_ERASED_A 0x0010
#define KS_FL_ERASED_B 0x0020
#define KS_FL_CRC_FAIL 0x0040
#define KS_FL_CALIBRATED 0x0080
#define KS_FL_SENSE_FAIL_A 0x0100
#define KS_FL_SENSE_FAIL_B 0x0200
#define KS_FL_GARBAGE_A 0x0400
#define KS_FL_GARBAGE_B 0x0800
#define KS_FL_BLOCKED_A 0x1000
#define KS_FL_BLOCKED_B 0x2000

/* ks_job_field selectors */
#define KS_JF_DONE 0
#define KS_JF_STATUS 1
#define KS_JF_PASSES 2
#define KS_JF_ITERATIONS 3
#define KS_JF_SYNDROME_A 4
#define KS_JF_SYNDROME_B 5
#define KS_JF_EXCLUDED 6
#define KS_JF_FLAGS 7
#define KS_JF_DMA_BYTES 8
#define KS_JF_WEIGHT_A 9
#define KS_JF_WEIGHT_B 10
#define KS_JF_CONVERGED 11
#define KS_JF_DIE_CLASS_A 12
#define KS_JF_DIE_CLASS_B 13
#define KS_JF_ZERO_A 14
#define KS_JF_ZERO_B 15
#define KS_JF_CAUSE 16

/* reject causes that the model checks */
#define KS_CAUSE_CODE 3
#define KS_CAUSE_PASSES 4
#define KS_CAUSE_LOCATOR 6
#define KS_CAUSE_SAME_CHANNEL 7

/* excluded replica field */
#define KS_EX_NONE 0
#define KS_EX_A 1
#define KS_EX_B 2
#define KS_EX_BOTH 3

/* jobs, ks_job_pass returns 1 once the job has completed */
int ks_die_class_set(int channel, int die, int die_class);
int ks_die_class_get(int channel, int die);
int ks_job_new(int code_slot, int frame_handle, int max_passes, int descriptor_iterations);
int ks_job_pass(int job, int outcome_a, int outcome_b);
int ks_job_host_error(int job);
int ks_job_field(int job, int which);
int ks_job_dma_byte(int job, int index);
int ks_job_free(int job);

/* calibration, ks_cal_count_frame returns 1 when the frame starts a derivation by the frame threshold */
int ks_cal_clear(void);
int ks_cal_reset(void);
int ks_cal_count_frame(int code_slot, int handle, int class_a, int weight_a, int class_b,
                       int weight_b);
unsigned int ks_cal_count(int die_class, int pattern, int bit);
int ks_cal_count_set(int die_class, int pattern, int bit, unsigned int value);
unsigned int ks_cal_frames(void);
unsigned int ks_cal_frames_since(void);
unsigned int ks_cal_total(int die_class);
int ks_cal_log2(unsigned int x);
int ks_cal_entry(unsigned int count0, unsigned int count1, int scale);
unsigned int ks_cal_derive_tables(void);
unsigned int ks_cal_derive(void);
/* a derivation step by step: start (1, or 0 while one is busy), take of the tables, end (1 when
   the frame threshold starts the next one) */
int ks_cal_derive_start(void);
unsigned int ks_cal_derive_take(void);
int ks_cal_derive_end(void);
int ks_cal_busy(void);
int ks_cal_holding(void);
/* a write of CAL_FRAME_THRESHOLD, 1 when it starts a derivation */
int ks_cal_threshold_write(int value);
unsigned int ks_cal_held_frames(void);

/* read-threshold tracking, offsets are signed offset units and a sense record is
   (level << 8) | (hard & 0xFF) */
#define KS_TRACK_UNSET (-1000)

int ks_track_log8(unsigned int x);
int ks_track_step(unsigned int low, unsigned int high, int gain, int dead_band, int step_max);
int ks_track_new_offset(int anchor, int step, int limit);
int ks_sat8(int x);
/* entry is RECIPE_DATA with RELATIVE in bit 24, ignored in pass 0, and the result is o_freq_offsets */
int ks_sense_offsets(int entry, int pass, int enable, int tracked);
int ks_sense_record(int offsets);
int ks_track_reset(void);
int ks_track_params(int min_count, int gain, int dead_band, int step_max, int limit);
int ks_track_enable(int enable);
int ks_track_enabled(void);
int ks_track_write_offset(int die_class, int value);
int ks_track_clear(void);
int ks_cal_count_frame_tracked(int code_slot, int handle, int class_a, int weight_a, int record_a, int class_b,
                               int weight_b, int record_b);
int ks_track_pending(int die_class);
/* the offset that the class would move to now, KS_TRACK_UNSET when A is not set */
int ks_track_decision(int die_class);
/* 1 when T changed, 0 when only the counts were cleared, -1 with no pending move or when T would
   change while a derivation is busy */
int ks_track_move(int die_class);
int ks_track_offset(int die_class);
unsigned int ks_track_low(int die_class);
unsigned int ks_track_high(int die_class);
int ks_track_anchor(int die_class);
unsigned int ks_track_moves(void);
/* presets L, H and A of a class (KS_TRACK_UNSET leaves A unset), for self-tests near saturation */
int ks_track_set(int die_class, unsigned int low, unsigned int high, int anchor);

/* prng */
unsigned int ks_random(unsigned int seed, unsigned int index);

#ifdef __cplusplus
}
#endif

#endif
