#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/ks_model.h"

#ifdef __cplusplus
extern "C" {
#endif
int ks_model_selftest(void);
#ifdef __cplusplus
}
#endif

static int errors;

#define CHECK(condition, ...)               \
  do {                                      \
    if (!(condition)) {                     \
      errors++;                             \
      printf("selftest error: " __VA_ARGS__); \
      printf("\n");                         \
    }                                       \
  } while (0)

/* crc-32c check values */

static unsigned crc_of(const uint8_t *bytes, int length) {
  unsigned crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++) crc = ks_crc32c_byte(crc, bytes[i]);
  return ~crc;
}

static void test_crc(void) {
  uint8_t buffer[32];
  CHECK(ks_crc32c_string("123456789") == 0xE3069283u, "crc of 123456789 is %08x",
        ks_crc32c_string("123456789"));
  CHECK(ks_crc32c_string("") == 0x00000000u, "crc of the empty string");
  memset(buffer, 0, sizeof(buffer));
  CHECK(crc_of(buffer, 32) == 0x8A9136AAu, "crc of 32 zero bytes is %08x", crc_of(buffer, 32));
  memset(buffer, 0xFF, sizeof(buffer));
  CHECK(crc_of(buffer, 32) == 0x62A8AB43u, "crc of 32 ones bytes is %08x", crc_of(buffer, 32));
  for (int i = 0; i < 32; i++) buffer[i] = (uint8_t)i;
  CHECK(crc_of(buffer, 32) == 0x46DD794Eu, "crc of 0..31 is %08x", crc_of(buffer, 32));
  for (int i = 0; i < 32; i++) buffer[i] = (uint8_t)(31 - i);
  CHECK(crc_of(buffer, 32) == 0x113FDB5Cu, "crc of 31..0 is %08x", crc_of(buffer, 32));
}

/* default code against its committed image */

static void test_default_code(void) {
  CHECK(ks_code_load_default(0) == 0, "default code does not build");
  CHECK(ks_code_param(0, KS_P_Z) == 256 && ks_code_param(0, KS_P_MB) == 16 &&
            ks_code_param(0, KS_P_NB) == 144 && ks_code_param(0, KS_P_E) == 576,
        "default code parameters");
  CHECK(ks_code_param(0, KS_P_K) == 32768 && ks_code_param(0, KS_P_N) == 36864, "default code lengths");
  CHECK(ks_code_param(0, KS_P_ENCODABLE) == 1, "default code is not dual-diagonal");
  CHECK(ks_code_four_cycles(0) == 0, "default code has %d four-cycles", ks_code_four_cycles(0));

  int layer = 0;
  int degree = 0;
  for (int i = 0; i < 576; i++) {
    unsigned word = ks_code_image_word(0, KS_IMG_SCHEDULE + i);
    degree++;
    if (word & 0x800000u) {
      CHECK(degree == 36, "layer %d has degree %d", layer, degree);
      layer++;
      degree = 0;
    }
  }
  CHECK(layer == 16, "default schedule has %d layers", layer);

  int file_status = ks_code_load_file(1, "tests/cases/default_code.img");
  CHECK(file_status == 0, "tests/cases/default_code.img does not load (%d)", file_status);
  for (int address = 0; address < 0x1000 && file_status == 0; address++) {
    if (ks_code_image_word(0, address) != ks_code_image_word(1, address)) {
      CHECK(0, "committed default image differs from the generator at %03x", address);
      break;
    }
  }
}

/* commit checks */

static void test_commit_checks(void) {
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  unsigned word = ks_code_image_word(2, KS_IMG_SCHEDULE);
  ks_code_image_set(2, KS_IMG_SCHEDULE, (word & ~0xFFu) | 200u);
  CHECK(ks_code_commit(2) == KS_COMMIT_SHIFT, "shift of 200 with Z 128 accepted");
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  ks_code_image_set(2, KS_IMG_PARAM, ks_code_image_word(2, KS_IMG_PARAM) & ~0x1F00u);
  CHECK(ks_code_commit(2) == KS_COMMIT_MB, "Mb of 0 accepted");
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  word = ks_code_image_word(2, KS_IMG_SCHEDULE + 3);
  ks_code_image_set(2, KS_IMG_SCHEDULE + 3, word ^ 0x1u);
  CHECK(ks_code_commit(2) == KS_COMMIT_OK && ks_code_views_agree(2) == 0,
        "views that disagree are committed but reported");
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  CHECK(ks_code_views_agree(2) == 1, "views of a test code disagree");
  word = ks_code_image_word(2, KS_IMG_COLUMN_VIEW + 2);
  ks_code_image_set(2, KS_IMG_COLUMN_VIEW + 2, word | 0x0F00u);
  CHECK(ks_code_commit(2) == KS_COMMIT_INDEX, "row 15 of Mb 4 accepted");
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  ks_code_image_set(2, KS_IMG_COUNT, 641);
  CHECK(ks_code_commit(2) == KS_COMMIT_COUNT, "641 circulants accepted");
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  word = ks_code_image_word(2, KS_IMG_SCHEDULE + 1);
  ks_code_image_set(2, KS_IMG_SCHEDULE + 1, word | 0x800000u);
  CHECK(ks_code_commit(2) == KS_COMMIT_LAYER, "extra layer end accepted");
  ks_code_make_test(2, KS_TEST_SMALL, 1);
  word = ks_code_image_word(2, KS_IMG_COLUMN_VIEW + 1);
  ks_code_image_set(2, KS_IMG_COLUMN_VIEW + 1, word ^ 0x8000u);
  CHECK(ks_code_commit(2) == KS_COMMIT_COLUMN, "column count changed and accepted");
}

/* encoder, scrambler and clean reads on every test code */

static int bits_of_key(int channel, int die, int block, int page, int n) {
  uint64_t x = (0x4B53ull << 48) | ((uint64_t)channel << 40) | ((uint64_t)die << 32) |
               ((uint64_t)block << 16) | (uint64_t)page;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  return (int)((x >> n) & 1);
}

static void test_encoder(void) {
  static const int kinds[] = {KS_TEST_SMALL,        KS_TEST_TRIPLE_LAYER, KS_TEST_MB2,
                              KS_TEST_MIXED_DEGREE, KS_TEST_COL_DEGREE16, KS_TEST_RANDOM,
                              KS_TEST_LARGEST,      KS_TEST_SMALL | KS_TEST_Z256,
                              KS_TEST_RANDOM | KS_TEST_Z256};
  for (unsigned k = 0; k < sizeof(kinds) / sizeof(kinds[0]); k++) {
    for (int seed = 1; seed <= 3; seed++) {
      int status = ks_code_make_test(3, kinds[k], seed);
      CHECK(status == 0, "test code %x seed %d refused (%x)", kinds[k], seed, status);
      if (status) continue;
      CHECK(ks_code_param(3, KS_P_ENCODABLE) == 1, "test code %x is not encodable", kinds[k]);
      int handle = ks_frame_new(3, KS_CH_CLEAN, 0, (unsigned)(seed * 7 + k));
      CHECK(handle >= 0, "no frame on test code %x", kinds[k]);
      if (handle < 0) continue;
      CHECK(ks_frame_syndrome_weight(handle, 0) == 0, "clean read of test code %x has syndrome %d",
            kinds[k], ks_frame_syndrome_weight(handle, 0));
      CHECK(ks_frame_bit_errors(handle, 1) == 0, "clean read of replica B differs");
      unsigned crc = ks_crc32c_frame(handle);
      int bytes = ks_code_param(3, KS_P_DATA_BYTES);
      unsigned stored = 0;
      for (int i = 0; i < 4; i++) stored |= (unsigned)ks_frame_data_byte(handle, bytes - 4 + i) << (8 * i);
      CHECK(crc == stored, "data crc of test code %x", kinds[k]);
      ks_frame_free(handle);
    }
  }
  CHECK(ks_code_make_test(3, KS_TEST_TRIPLE_LAYER, 1) == 0, "triple-layer code");

  /* scrambler: delivered hard plane of a clean read is the codeword xor the key */
  int handle = ks_frame_new_data(0, 99);
  ks_frame_locator(handle, 0, 3, 1, 812, 40);
  ks_frame_read(handle, 0, KS_CH_CLEAN, 0, 0, 1);
  unsigned delivered = ks_frame_plane_word(handle, 0, KS_PLANE_HARD, 0);
  unsigned codeword = ks_frame_codeword_word(handle, 0);
  unsigned key = 0;
  for (int b = 0; b < 32; b++) key |= (unsigned)bits_of_key(3, 1, 812, 40, b) << b;
  CHECK((delivered ^ codeword) == key, "key stream of ch3/die1/blk812/pg40");
  CHECK(ks_frame_syndrome_weight(handle, 0) == 0, "syndrome of a clean scrambled read");
  ks_frame_free(handle);
}

/* channel kinds */

static void test_channels(void) {
  ks_code_load_default(0);
  int handle = ks_frame_new_data(0, 61);

  /* tlc drift of -0.4: lowering all three thresholds by 0.3 removes most errors */
  ks_frame_read(handle, 0, KS_CH_TLC, 6000, 0, 1);
  int plain = ks_frame_bit_errors(handle, 0);
  int offsets = (0xE2 << 16) | (0xE2 << 8) | 0xE2;
  ks_frame_read(handle, 0, KS_CH_TLC, 6000, offsets, 1);
  int shifted = ks_frame_bit_errors(handle, 0);
  CHECK(plain > 2 * shifted && shifted > 0, "tlc offsets: %d errors at 0, %d at -0.3", plain, shifted);

  /* strobes straddle the hard threshold */
  int order_errors = 0;
  for (int w = 0; w < 64; w++) {
    unsigned hard = ks_frame_plane_word(handle, 0, KS_PLANE_HARD, w);
    unsigned strobe1 = ks_frame_plane_word(handle, 0, KS_PLANE_STROBE1, w);
    unsigned strobe2 = ks_frame_plane_word(handle, 0, KS_PLANE_STROBE2, w);
    order_errors += (strobe1 & ~hard) != 0 || (hard & ~strobe2) != 0;
  }
  CHECK(order_errors == 0, "strobe 1 below hard below strobe 2");

  /* burst of 512 bits from bit 1024 on an otherwise clean read */
  ks_channel_set(KS_CFG_BURST_START, 1024);
  ks_channel_set(KS_CFG_BURST_LENGTH, 512);
  ks_frame_read(handle, 1, KS_CH_BURST, 20000, 0, 2);
  int inside = 0;
  int total = ks_frame_bit_errors(handle, 1);
  for (int bit = 1024; bit < 1536; bit++) {
    int descrambled = ks_frame_pattern(handle, 1, bit) & 1;
    inside += descrambled != (int)((ks_frame_codeword_word(handle, bit / 32) >> (bit % 32)) & 1);
  }
  CHECK(inside == total && inside > 200 && inside < 312, "burst: %d errors inside of %d", inside, total);
  ks_channel_set(KS_CFG_BURST_START, 0);
  ks_channel_set(KS_CFG_BURST_LENGTH, 256);

  /* erased page with a few zeros */
  ks_channel_set(KS_CFG_ERASED_ZEROS, 10);
  ks_frame_read(handle, 0, KS_CH_ERASED, 0, 0, 3);
  int zeros = ks_frame_zero_count(handle, 0);
  CHECK(zeros >= 9 && zeros <= 10, "erased page with %d zeros", zeros);
  ks_channel_set(KS_CFG_ERASED_ZEROS, 0);

  /* misdirected page: about half the checks fail */
  ks_frame_read(handle, 0, KS_CH_MISDIRECTED, 20000, 0, 4);
  int weight = ks_frame_syndrome_weight(handle, 0);
  CHECK(weight > 1848 && weight < 2248, "misdirected syndrome weight %d", weight);
  ks_frame_free(handle);
}

/* merge arithmetic */

static void test_merge(void) {
  CHECK(ks_weighted(-7, 2) == -4 && ks_weighted(7, 2) == 4, "3/4 of 7");
  CHECK(ks_weighted(-7, 1) == -3 && ks_weighted(-1, 1) == 0, "1/2 rounds toward zero");
  CHECK(ks_weighted(-64, 3) == -64 && ks_weighted(63, 0) == 0, "full and zero weight");
  CHECK(ks_merge(63, 3, 63, 3) == 63 && ks_merge(-64, 3, -64, 3) == -63, "merge saturates to 63");
  CHECK(ks_merge(40, 3, -64, 0) == 40, "weight 0 contributes nothing");
  CHECK(ks_merge(-64, 2, 20, 1) == -38, "-48 + 10");
}

/* decoder */

static void test_decoder(void) {
  ks_code_load_default(0);

  int handle = ks_frame_new(0, KS_CH_CLEAN, 0, 5);
  ks_frame_merge(handle, 0, 3, 0, 0);
  CHECK(ks_decode(0, handle, 8) == 1, "clean frame does not converge");
  CHECK(ks_dec_layers(handle) == 16 && ks_dec_iterations(handle) == 1,
        "clean frame takes %d layers", ks_dec_layers(handle));
  ks_frame_free(handle);

  for (int seed = 1; seed <= 3; seed++) {
    handle = ks_frame_new(0, KS_CH_AWGN, 5000, (unsigned)seed);
    CHECK(ks_frame_bit_errors(handle, 0) > 100, "5 dB frame has only %d raw errors",
          ks_frame_bit_errors(handle, 0));
    ks_frame_merge(handle, 0, 3, 0, 3);
    int converged = ks_decode(0, handle, 20);
    CHECK(converged == 1 && ks_dec_bit_errors(handle) == 0 && ks_dec_crc_ok(handle) == 1,
          "two replicas at 5 dB, seed %d: converged %d, %d errors", seed, converged,
          ks_dec_bit_errors(handle));
    ks_frame_merge(handle, 0, 3, 0, 0);
    converged = ks_decode(0, handle, 20);
    CHECK(converged == 1 && ks_dec_bit_errors(handle) == 0, "replica A at 5 dB, seed %d", seed);
    CHECK(ks_dec_iterations(handle) == (ks_dec_layers(handle) + 15) / 16, "iterations of %d layers",
          ks_dec_layers(handle));
    ks_frame_free(handle);
  }

  /* a budget too small stops unconverged at budget x Mb layers */
  handle = ks_frame_new(0, KS_CH_AWGN, 4000, 11);
  ks_frame_merge(handle, 0, 3, 0, 0);
  CHECK(ks_decode(0, handle, 1) == 0 && ks_dec_layers(handle) == 16 && ks_dec_iterations(handle) == 1,
        "budget of one iteration");
  ks_frame_free(handle);

  for (int kind = KS_TEST_SMALL; kind <= KS_TEST_LARGEST; kind++) {
    ks_code_make_test(4, kind, 2);
    handle = ks_frame_new(4, KS_CH_AWGN, 7000, 21);
    ks_frame_merge(handle, 0, 3, 0, 3);
    int converged = ks_decode(4, handle, 30);
    CHECK(converged == 1 && ks_dec_bit_errors(handle) == 0, "test code %d at 7 dB", kind);
    ks_frame_free(handle);
  }
}

/* classification and job status */

static int run_job(int frame, int passes, int outcome_a, int outcome_b) {
  int job = ks_job_new(0, frame, passes, 20);
  while (!ks_job_field(job, KS_JF_DONE)) ks_job_pass(job, outcome_a, outcome_b);
  return job;
}

static void test_status(void) {
  ks_code_load_default(0);
  ks_reg_defaults();
  int threshold = ks_reg_get(KS_REG_ERASED_THRESHOLD);

  int classified = ks_classify(1, 1, threshold, threshold, 0, 0);
  CHECK(classified & KS_CL_ERASED_JOB, "both at the erased threshold");
  classified = ks_classify(1, 1, threshold, threshold + 1, 2000, 100);
  CHECK(!(classified & KS_CL_ERASED_JOB) && (classified & KS_CL_ERASED_A) &&
            KS_CL_WEIGHT_A(classified) == 0 && KS_CL_WEIGHT_B(classified) == 3,
        "one erased replica");
  classified = ks_classify(0, 1, threshold, threshold, 0, 0);
  CHECK(!(classified & KS_CL_ERASED_JOB) && (classified & KS_CL_ERASED_B) && (classified & KS_CL_NO_DECODE),
        "erased plus not delivered");
  int t1 = ks_reg_get(KS_REG_WEIGHT_THRESHOLD1);
  int t2 = ks_reg_get(KS_REG_WEIGHT_THRESHOLD2);
  int t3 = ks_reg_get(KS_REG_WEIGHT_THRESHOLD3);
  CHECK(ks_classify(1, 1, 9000, 9000, 500 + t1, 500) == 0xF, "d at threshold 1");
  CHECK(ks_classify(1, 1, 9000, 9000, 500 + t1 + 1, 500) == 0xE, "d above threshold 1");
  CHECK(ks_classify(1, 1, 9000, 9000, 500, 500 + t2 + 1) == 0x7, "d above threshold 2");
  CHECK(ks_classify(1, 1, 9000, 9000, 500 + t3 + 1, 500) == 0xC, "d above threshold 3");
  int garbage = ks_reg_get(KS_REG_GARBAGE_THRESHOLD);
  CHECK(ks_classify(1, 0, 9000, 0, garbage, 0) == 0x3, "lone replica at the garbage threshold");
  CHECK(ks_classify(1, 0, 9000, 0, garbage + 1, 0) == KS_CL_NO_DECODE, "lone replica above it");
  CHECK(ks_classify(1, 1, 9000, 9000, 4000, 100) == 0xC, "misdirected replica beside a good one");

  /* erased */
  int frame = ks_frame_new(0, KS_CH_ERASED, 0, 31);
  int job = run_job(frame, 4, KS_OUT_DELIVERED, KS_OUT_DELIVERED);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_ERASED && ks_job_field(job, KS_JF_PASSES) == 1 &&
            ks_job_field(job, KS_JF_DMA_BYTES) == 0 && ks_job_field(job, KS_JF_EXCLUDED) == 0 &&
            ks_job_field(job, KS_JF_FLAGS) == (KS_FL_ERASED_A | KS_FL_ERASED_B) &&
            ks_job_field(job, KS_JF_ITERATIONS) == 0,
        "erased page");
  ks_job_free(job);

  /* one replica times out */
  ks_frame_read(frame, 0, KS_CH_AWGN, 5500, 0, 1);
  job = run_job(frame, 4, KS_OUT_DELIVERED, KS_OUT_TIMEOUT);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_CORRECTED_SINGLE &&
            ks_job_field(job, KS_JF_EXCLUDED) == KS_EX_B && ks_job_field(job, KS_JF_FLAGS) == KS_FL_TIMEOUT_B &&
            ks_job_field(job, KS_JF_SYNDROME_B) == 0 && ks_job_field(job, KS_JF_ZERO_B) == 0,
        "replica B timed out");
  int bytes_match = ks_job_field(job, KS_JF_DMA_BYTES) == 4096;
  for (int i = 0; i < 4096 && bytes_match; i++) bytes_match = ks_job_dma_byte(job, i) == ks_frame_data_byte(frame, i);
  CHECK(bytes_match, "dma bytes of a corrected job");
  ks_job_free(job);

  /* both good */
  ks_frame_read(frame, 1, KS_CH_AWGN, 5500, 0, 2);
  job = run_job(frame, 4, KS_OUT_DELIVERED, KS_OUT_DELIVERED);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_CORRECTED && ks_job_field(job, KS_JF_EXCLUDED) == KS_EX_NONE,
        "two good replicas");
  ks_job_free(job);

  /* misdirected B beside a good A */
  ks_frame_read(frame, 1, KS_CH_MISDIRECTED, 5500, 0, 3);
  job = run_job(frame, 4, KS_OUT_DELIVERED, KS_OUT_DELIVERED);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_CORRECTED_SINGLE && ks_job_field(job, KS_JF_EXCLUDED) == KS_EX_B &&
            ks_job_field(job, KS_JF_FLAGS) == KS_FL_GARBAGE_B,
        "misdirected replica B");
  ks_job_free(job);

  /* uncorrectable only after every pass */
  ks_frame_read(frame, 0, KS_CH_MISDIRECTED, 5500, 0, 4);
  job = run_job(frame, 3, KS_OUT_DELIVERED, KS_OUT_DELIVERED);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_UNCORRECTABLE && ks_job_field(job, KS_JF_PASSES) == 3,
        "two misdirected replicas, three passes");
  ks_job_free(job);
  job = run_job(frame, 2, KS_OUT_SHORT, KS_OUT_TIMEOUT);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_UNCORRECTABLE && ks_job_field(job, KS_JF_PASSES) == 2 &&
            ks_job_field(job, KS_JF_FLAGS) == (KS_FL_TIMEOUT_B | KS_FL_PACKET_A),
        "nothing delivered in two passes");
  ks_job_free(job);

  /* rejected */
  job = ks_job_new(0, frame, 0, 20);
  CHECK(ks_job_field(job, KS_JF_DONE) == 1 && ks_job_field(job, KS_JF_STATUS) == KS_ST_REJECTED, "zero passes");
  ks_job_free(job);
  job = ks_job_new(0, frame, 9, 20);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_REJECTED, "nine passes");
  ks_job_free(job);
  ks_frame_locator(frame, 1, ks_frame_locator_field(frame, 0, 0), 2, 3, 4);
  job = ks_job_new(0, frame, 4, 20);
  CHECK(ks_job_field(job, KS_JF_STATUS) == KS_ST_REJECTED && ks_job_field(job, KS_JF_CAUSE) == KS_CAUSE_SAME_CHANNEL,
        "replicas on one channel");
  ks_job_free(job);
  ks_frame_locator(frame, 1, 16, 2, 3, 4);
  job = ks_job_new(0, frame, 0, 20);
  CHECK(ks_job_field(job, KS_JF_CAUSE) == KS_CAUSE_PASSES, "passes checked before the locator");
  ks_job_free(job);
  job = ks_job_new(0, frame, 4, 20);
  CHECK(ks_job_field(job, KS_JF_CAUSE) == KS_CAUSE_LOCATOR, "channel 16");
  ks_job_free(job);
  ks_frame_free(frame);

  CHECK(ks_budget(0) == ks_reg_get(KS_REG_ITER_DEFAULT) && ks_budget(63) == ks_reg_get(KS_REG_ITER_MAX) &&
            ks_budget(5) == 5,
        "iteration budget");
}

/* calibration */

static void test_cal_arithmetic(void) {
  CHECK(ks_cal_log2(1) == 0 && ks_cal_log2(2) == 8 && ks_cal_log2(3) == 12 && ks_cal_log2(5) == 18,
        "L of 1, 2, 3, 5");
  CHECK(ks_cal_log2(9) == 25 && ks_cal_log2(15) == 31 && ks_cal_log2(16) == 32 && ks_cal_log2(100) == 52,
        "L of 9, 15, 16, 100");
  CHECK(ks_cal_log2(0xFFFFFFFFu) == 255, "L of 2^32 - 1");

  /* zero counts */
  CHECK(ks_cal_entry(5, 0, 6) == 63 && ks_cal_entry(0, 5, 6) == -63 && ks_cal_entry(0, 0, 6) == 0,
        "zero-count entries");
  CHECK(ks_cal_entry(0xFFFFFFFFu, 0, 0) == 63 && ks_cal_entry(0, 1, 0) == -63, "zero count ignores the scale");

  /* saturated counts, n + 1 = 2^32 gives L = 256 */
  CHECK(ks_cal_entry(0xFFFFFFFFu, 1, 1) == 16, "(248 x 1 + 8) >> 4 is %d", ks_cal_entry(0xFFFFFFFFu, 1, 1));
  CHECK(ks_cal_entry(0xFFFFFFFFu, 0xFFFFFFFEu, 16) == 1 && ks_cal_entry(0xFFFFFFFEu, 0xFFFFFFFFu, 16) == -1,
        "256 against 255");
  CHECK(ks_cal_entry(0xFFFFFFFFu, 0xFFFFFFFFu, 255) == 0, "two saturated counts");
  CHECK(ks_cal_entry(0xFFFFFFFFu, 1, 6) == 63 && ks_cal_entry(1, 0xFFFFFFFFu, 255) == -63,
        "entries saturate to -63..63");

  /* ties of (|D| x scale + 8) >> 4 round away from zero */
  CHECK(ks_cal_entry(2, 1, 6) == 2 && ks_cal_entry(1, 2, 6) == -2, "D = 4, scale 6");
  CHECK(ks_cal_entry(2, 1, 2) == 1 && ks_cal_entry(1, 2, 2) == -1, "D = 4, scale 2");
  CHECK(ks_cal_entry(2, 1, 1) == 0 && ks_cal_entry(1, 2, 1) == 0, "D = 4, scale 1");

  /* negative D, L(4) - L(100) = -36 */
  CHECK(ks_cal_entry(3, 99, 6) == -14, "(36 x 6 + 8) >> 4 is %d", -ks_cal_entry(3, 99, 6));
  CHECK(ks_cal_entry(99, 3, 6) == 14 && ks_cal_entry(3, 99, 0) == 0, "positive D and scale 0");
}

static void test_cal_derive(void) {
  static const int class3[8] = {63, 0, 2, 0, 0, -1, 0, -63};
  static const int class4[8] = {5, 4, 3, 2, 1, 0, -1, -2};
  int agree;

  ks_cal_clear();
  ks_reg_set(KS_REG_CAL_MIN_COUNT, 40);
  ks_reg_set(KS_REG_CAL_SCALE, 6);

  /* class 3 at exactly the minimum, class 4 one below */
  ks_cal_count_set(3, 0, 0, 20);
  ks_cal_count_set(3, 7, 1, 10);
  ks_cal_count_set(3, 2, 0, 2);
  ks_cal_count_set(3, 2, 1, 1);
  ks_cal_count_set(3, 5, 0, 3);
  ks_cal_count_set(3, 5, 1, 4);
  ks_cal_count_set(4, 0, 0, 39);
  for (int p = 0; p < 8; p++) ks_llr_table_set(4, p, class4[p]);

  /* class 9 total saturates */
  ks_cal_count_set(9, 0, 0, 0xFFFFFFFFu);
  ks_cal_count_set(9, 7, 1, 0xFFFFFFFFu);
  CHECK(ks_cal_total(3) == 40 && ks_cal_total(4) == 39 && ks_cal_total(9) == 0xFFFFFFFFu, "class totals");

  CHECK(ks_cal_derive() == ((1u << 3) | (1u << 9)), "derivation with minimum 40");
  agree = 1;
  for (int p = 0; p < 8; p++) agree &= ks_llr_table_get(3, p) == class3[p] && ks_llr_table_get(4, p) == class4[p];
  CHECK(agree, "class 3 derived and class 4 kept");
  CHECK(ks_llr_table_get(9, 0) == 63 && ks_llr_table_get(9, 7) == -63 && ks_llr_table_get(9, 3) == 0,
        "saturated class");

  /* a saturated total meets the largest minimum */
  ks_llr_table_default(3);
  ks_llr_table_default(9);
  ks_reg_set(KS_REG_CAL_MIN_COUNT, (int)0xFFFFFFFFu);
  CHECK(ks_cal_derive() == (1u << 9), "derivation with minimum 2^32 - 1");
  CHECK(ks_llr_table_get(3, 0) == ks_llr_default_entry(0) && ks_llr_table_get(9, 0) == 63,
        "class below the largest minimum kept");

  CHECK(ks_cal_count(3, 0, 0) == 20, "counts changed by a derivation");
  ks_reg_set(KS_REG_CAL_MIN_COUNT, 0);
  for (int c = 0; c < 32; c++) ks_llr_table_default(c);
  CHECK(ks_cal_derive() == 0xFFFFFFFFu && ks_llr_table_get(0, 0) == 0 && ks_llr_table_get(3, 7) == -63,
        "minimum 0 derives every class, empty ones to 0");

  ks_cal_clear();
  for (int c = 0; c < 32; c++) ks_llr_table_default(c);
  ks_reg_defaults();
}

static void test_cal_count(void) {
  unsigned expected[8][2];
  unsigned total = 0;
  int agree;

  ks_code_load_default(0);
  ks_cal_clear();
  int frame = ks_frame_new(0, KS_CH_AWGN, 4500, 41);
  ks_frame_merge(frame, 0, 3, 0, 3);
  ks_decode(0, frame, 20);
  CHECK(ks_dec_converged(frame) && ks_dec_crc_ok(frame), "calibration frame does not decode");

  /* replica A in class 5, B excluded */
  CHECK(ks_cal_count_frame(0, frame, 5, 3, 6, 0) == 0, "count of one frame");
  memset(expected, 0, sizeof(expected));
  for (int i = 0; i < 32768; i++)
    expected[ks_frame_pattern(frame, 0, i)][(ks_dec_word(frame, i / 32) >> (i % 32)) & 1]++;
  agree = 1;
  for (int p = 0; p < 8; p++)
    for (int b = 0; b < 2; b++) {
      agree &= ks_cal_count(5, p, b) == expected[p][b];
      total += ks_cal_count(5, p, b);
    }
  CHECK(agree && total == 32768, "class 5 counts %u bits", total);
  CHECK(ks_cal_total(6) == 0, "weight-0 replica counted");
  CHECK(ks_cal_count(5, 0, 0) > ks_cal_count(5, 0, 1) && ks_cal_count(5, 7, 1) > ks_cal_count(5, 7, 0),
        "strong patterns agree with the decoded bits");

  /* both replicas in one class */
  CHECK(ks_cal_count_frame(0, frame, 5, 1, 5, 2) == 0, "count of a second frame");
  CHECK(ks_cal_total(5) == 3 * 32768, "two replicas of class 5 add %u", ks_cal_total(5) - 32768);
  CHECK(ks_cal_frames() == 2 && ks_cal_frames_since() == 2, "frames counted");

  /* counts saturate */
  for (int p = 0; p < 8; p++)
    for (int b = 0; b < 2; b++) ks_cal_count_set(7, p, b, 0xFFFFFFFEu);
  ks_cal_count_frame(0, frame, 0, 0, 7, 3);
  agree = 1;
  for (int p = 0; p < 8; p++)
    for (int b = 0; b < 2; b++) agree &= ks_cal_count(7, p, b) >= 0xFFFFFFFEu;
  int hit = ks_frame_pattern(frame, 1, 0);
  CHECK(agree && ks_cal_count(7, hit, ks_dec_word(frame, 0) & 1) == 0xFFFFFFFFu, "count wrapped");

  /* frame threshold */
  ks_cal_reset();
  ks_reg_set(KS_REG_CAL_FRAME_THRESHOLD, 2);
  CHECK(ks_cal_count_frame(0, frame, 1, 3, 2, 3) == 0 && ks_cal_count_frame(0, frame, 1, 3, 2, 3) == 1,
        "second frame reaches the threshold");
  CHECK(ks_cal_frames_since() == 0 && ks_cal_frames() == 2 && ks_cal_busy(), "threshold starts a derivation");
  CHECK(ks_cal_derive_start() == 0, "DERIVE taken while busy");

  /* frames while the derivation waits count at once, and the threshold waits for its end */
  CHECK(ks_cal_count_frame(0, frame, 1, 3, 2, 3) == 0 && ks_cal_count_frame(0, frame, 1, 3, 2, 3) == 0,
        "threshold reached while a derivation waits starts another");
  CHECK(ks_cal_frames_since() == 2 && ks_cal_frames() == 4 && ks_cal_total(1) == 4 * 32768,
        "frames while waiting not counted at once");
  ks_cal_derive_take();
  CHECK(ks_cal_derive_end() == 1 && ks_cal_frames_since() == 0 && ks_cal_busy(),
        "threshold reached while waiting starts no derivation at the end");

  /* frames held while the tables are taken wait for the end, also across a clear */
  ks_cal_derive_take();
  CHECK(ks_cal_holding() && ks_cal_count_frame(0, frame, 1, 3, 2, 0) == 0 &&
            ks_cal_count_frame(0, frame, 1, 3, 2, 0) == 0,
        "held frames start a derivation");
  CHECK(ks_cal_held_frames() == 2 && ks_cal_frames() == 4 && ks_cal_frames_since() == 0 &&
            ks_cal_total(1) == 4 * 32768,
        "held frames added before the end");
  ks_cal_clear();
  CHECK(ks_cal_derive_end() == 1 && ks_cal_frames() == 2 && ks_cal_frames_since() == 0 &&
            ks_cal_total(1) == 2 * 32768 && ks_cal_total(2) == 0 && ks_cal_held_frames() == 0,
        "held frames not added after a clear, or no derivation started by them");
  ks_reg_set(KS_REG_CAL_FRAME_THRESHOLD, 3);
  CHECK(ks_cal_derive_end() == 0 && !ks_cal_busy() && ks_cal_derive_end() == -1, "end of a derivation");
  CHECK(ks_cal_derive_start() == 1 && ks_cal_frames_since() == 0, "DERIVE when idle");
  ks_cal_reset();
  CHECK(!ks_cal_busy() && ks_cal_frames() == 0 && ks_cal_total(1) == 0, "reset");

  /* the threshold is a level: a write at or below the frames since starts a derivation at once */
  ks_cal_threshold_write(0);
  ks_cal_count_frame(0, frame, 1, 3, 2, 3);
  ks_cal_count_frame(0, frame, 1, 3, 2, 3);
  CHECK(ks_cal_threshold_write(3) == 0 && !ks_cal_busy(), "threshold above the frames since");
  CHECK(ks_cal_threshold_write(2) == 1 && ks_cal_busy() && ks_cal_frames_since() == 0,
        "threshold written at the frames since");
  ks_cal_count_frame(0, frame, 1, 3, 2, 3);
  CHECK(ks_cal_threshold_write(1) == 0 && ks_cal_busy(), "threshold written while busy");
  ks_cal_derive_take();
  CHECK(ks_cal_derive_end() == 1, "threshold written while busy is compared at the end");
  ks_cal_reset();

  ks_reg_defaults();
  ks_frame_free(frame);
}

/* read-threshold tracking */

static void test_track_arithmetic(void) {
  CHECK(ks_track_log8(1) == 0 && ks_track_log8(2) == 8 && ks_track_log8(3) == 12 && ks_track_log8(4) == 16,
        "log8 of 1 to 4");
  CHECK(ks_track_log8(7) == 22 && ks_track_log8(8) == 24 && ks_track_log8(9) == 25, "log8 of 7, 8 and 9");
  CHECK(ks_track_log8(15) == 31 && ks_track_log8(16) == 32 && ks_track_log8(17) == 32, "log8 of 15, 16 and 17");
  CHECK(ks_track_log8(0x7FFFFF) == 183 && ks_track_log8(0x800000) == 184 && ks_track_log8(0xFFFFFF) == 191,
        "log8 near 2^23 and 2^24");

  /* gain 16, dead band 2, step limit 16 */
  CHECK(ks_track_step(64, 16, 16, 2, 16) == 8, "L 4 x H: d = 48 - 32, step %d", ks_track_step(64, 16, 16, 2, 16));
  CHECK(ks_track_step(16, 64, 16, 2, 16) == -8, "H 4 x L: step %d", ks_track_step(16, 64, 16, 2, 16));
  CHECK(ks_track_step(10, 8, 16, 2, 16) == 0 && ks_track_step(8, 10, 16, 2, 16) == 0, "d = +-2 at the dead band");
  CHECK(ks_track_step(11, 8, 16, 2, 16) == 1 && ks_track_step(8, 11, 16, 2, 16) == -1,
        "d = +-3 just beyond the dead band");
  CHECK(ks_track_step(11, 8, 16, 3, 16) == 0, "d = 3 at a dead band of 3");
  CHECK(ks_track_step(12, 8, 16, 0, 16) == 2 && ks_track_step(13, 8, 16, 0, 16) == 2, "(4 x 16) >> 5, (5 x 16) >> 5");
  CHECK(ks_track_step(8, 17, 6, 2, 16) == -1 && ks_track_step(8, 18, 6, 2, 16) == -1,
        "(8 x 6) >> 5 and (9 x 6) >> 5 round toward zero");
  CHECK(ks_track_step(5, 5, 255, 0, 127) == 0, "equal counts");

  /* step limit */
  CHECK(ks_track_step(1u << 20, 1, 16, 2, 16) == 16 && ks_track_step(1, 1u << 20, 16, 2, 16) == -16,
        "d = 160 limited to 16");
  CHECK(ks_track_step(1u << 20, 1, 16, 2, 100) == 80 && ks_track_step(1u << 20, 1, 16, 2, 80) == 80 &&
            ks_track_step(1u << 20, 1, 16, 2, 79) == 79,
        "d = 160 with gain 16 is 80, at and around the limit");
  CHECK(ks_track_step(0xFFFFFF, 1, 255, 0, 127) == 127, "(191 x 255) >> 5 limited to 127");

  /* zero counts take the largest step */
  CHECK(ks_track_step(0, 1000, 16, 2, 16) == -16 && ks_track_step(0, 1, 0, 255, 5) == -5, "zero L");
  CHECK(ks_track_step(1000, 0, 16, 2, 16) == 16 && ks_track_step(1, 0, 0, 255, 5) == 5, "zero H");

  /* clamp */
  CHECK(ks_track_new_offset(-20, 4, 64) == -24 && ks_track_new_offset(-20, -4, 64) == -16, "A - step");
  CHECK(ks_track_new_offset(60, -16, 64) == 64 && ks_track_new_offset(-60, 16, 64) == -64, "clamp at +-64");
  CHECK(ks_track_new_offset(64, 0, 64) == 64 && ks_track_new_offset(-48, 16, 64) == -64, "clamp at the edge");
  CHECK(ks_track_new_offset(-128, 127, 127) == -127 && ks_track_new_offset(127, -127, 127) == 127,
        "A - step beyond 8 bits does not wrap");
  CHECK(ks_track_new_offset(-30, 5, 0) == 0, "limit 0");

  /* sat8 */
  CHECK(ks_sat8(127) == 127 && ks_sat8(128) == 127 && ks_sat8(300) == 127, "sat8 at the top");
  CHECK(ks_sat8(-128) == -128 && ks_sat8(-129) == -128 && ks_sat8(-300) == -128, "sat8 at the bottom");
  CHECK(ks_sat8(0) == 0 && ks_sat8(-30) == -30, "sat8 inside");
}

static void test_sense_offsets(void) {
  /* pass 0 */
  CHECK(ks_sense_offsets(0, 0, 0, -30) == 0 && ks_sense_offsets(0x1FFFFFF, 0, 0, 5) == 0,
        "pass 0 with tracking disabled");
  CHECK(ks_sense_offsets(0, 0, 1, -30) == 0xE2E2E2 && ks_sense_offsets(0x1FFFFFF, 0, 1, -30) == 0xE2E2E2,
        "pass 0 at T = -30");
  CHECK(ks_sense_offsets(0x0A1420, 0, 1, 127) == 0x7F7F7F && ks_sense_offsets(0, 0, 1, 0) == 0, "pass 0 at T");

  /* later passes */
  CHECK(ks_sense_offsets(0x10A1420, 1, 0, -30) == 0x0A1420 && ks_sense_offsets(0x0A1420, 3, 0, -30) == 0x0A1420,
        "RELATIVE ignored with tracking disabled");
  CHECK(ks_sense_offsets(0x0EC0A14, 2, 1, -30) == 0xEC0A14, "absolute entry with tracking enabled");
  CHECK(ks_sense_offsets(0x1EC0A14, 1, 1, -30) == 0xCEECF6, "relative entry -20 10 20 at -30");
  CHECK(ks_sense_offsets(0x1000000, 1, 1, 12) == 0x0C0C0C, "relative zero entry");

  /* saturation */
  CHECK(ks_sense_offsets(0x1807F9C, 1, 1, -30) == 0x806180, "relative -128 127 -100 at -30: %06x",
        ks_sense_offsets(0x1807F9C, 1, 1, -30));
  CHECK(ks_sense_offsets(0x1807F9C, 1, 1, 30) == 0x9E7FBA, "relative -128 127 -100 at 30: %06x",
        ks_sense_offsets(0x1807F9C, 1, 1, 30));

  /* records */
  CHECK(ks_sense_record(0xE2E2E2) == 0x1E2 && ks_sense_record(0) == 0x100, "level records");
  CHECK(ks_sense_record(0xCEECF6) == 0x0CE && ks_sense_record(0x0A0A0B) == 0x00A &&
            ks_sense_record(0x0B0A0A) == 0x00B,
        "records that are not level");
}

/* gives the first `how_many` information bits from `first` whose decoded bit is `bit` the pattern `pattern` */
static int set_patterns(int frame, int replica, int first, int how_many, int pattern, int bit) {
  int index = first;
  for (int done = 0; done < how_many; index++) {
    if ((int)((ks_dec_word(frame, index / 32) >> (index % 32)) & 1) != bit) continue;
    int key = (int)((ks_frame_plane_word(frame, replica, KS_PLANE_HARD, index / 32) >> (index % 32)) & 1) ^
              (ks_frame_pattern(frame, replica, index) & 1);
    for (int plane = 0; plane < 3; plane++) {
      unsigned word = ks_frame_plane_word(frame, replica, plane, index / 32);
      unsigned value = (unsigned)(((pattern >> plane) & 1) ^ key);
      word = (word & ~(1u << (index % 32))) | (value << (index % 32));
      ks_frame_set_plane_word(frame, replica, plane, index / 32, word);
    }
    done++;
  }
  return index;
}

static int clean_frame(unsigned seed) {
  int frame = ks_frame_new(0, KS_CH_CLEAN, 0, seed);
  ks_frame_merge(frame, 0, 3, 0, 3);
  ks_decode(0, frame, 20);
  return frame;
}

static void test_track_count(void) {
  ks_code_load_default(0);
  ks_cal_reset();
  ks_llr_table_default(3);
  int plain = clean_frame(61);
  int weak = clean_frame(62);
  CHECK(ks_dec_converged(plain) && ks_dec_converged(weak), "tracking frames do not decode");

  /* replica A: L = 6 + 4, H = 3 + 2, replica B: L = 7, H = 1, and patterns that count in neither */
  int next = set_patterns(weak, 0, 0, 6, 5, 0);
  next = set_patterns(weak, 0, next, 4, 2, 1);
  next = set_patterns(weak, 0, next, 3, 4, 1);
  next = set_patterns(weak, 0, next, 2, 3, 0);
  next = set_patterns(weak, 0, next, 3, 5, 1);
  set_patterns(weak, 0, next, 2, 4, 0);
  next = set_patterns(weak, 1, 2000, 7, 2, 1);
  next = set_patterns(weak, 1, next, 1, 3, 0);
  set_patterns(weak, 1, next, 5, 2, 0);
  CHECK(ks_frame_pattern(weak, 0, 0) == 5 || ks_frame_pattern(weak, 0, 0) == 2 || ks_frame_pattern(weak, 0, 0) == 4 ||
            ks_frame_pattern(weak, 0, 0) == 3,
        "pattern of bit 0 not set");

  /* disabled: release 1.0 counts, no tracking */
  CHECK(ks_cal_count_frame_tracked(0, weak, 3, 3, 0x0EC, 4, 2, 0x105) == 0, "tracked count while disabled");
  CHECK(ks_cal_total(3) == 32768 && ks_cal_total(4) == 32768 && ks_cal_count(3, 5, 0) == 6 &&
            ks_cal_count(3, 5, 1) == 3 && ks_cal_count(4, 2, 1) == 7 && ks_cal_count(4, 2, 0) == 5,
        "pattern counts while disabled");
  CHECK(ks_track_low(3) == 0 && ks_track_high(3) == 0 && ks_track_anchor(3) == KS_TRACK_UNSET &&
            ks_track_low(4) == 0 && ks_cal_frames() == 1,
        "tracking counts while disabled");

  /* level at T: pattern counts and L H, A set by the first counted read */
  ks_cal_clear();
  ks_track_params(1000, 16, 2, 16, 64);
  ks_track_enable(1);
  CHECK(ks_cal_count_frame_tracked(0, weak, 3, 3, 0x100, 4, 1, 0x100) == 0, "tracked count");
  CHECK(ks_cal_total(3) == 32768 && ks_cal_total(4) == 32768, "pattern counts of level reads at T");
  CHECK(ks_track_low(3) == 10 && ks_track_high(3) == 5 && ks_track_anchor(3) == 0, "class 3 L %u H %u A %d",
        ks_track_low(3), ks_track_high(3), ks_track_anchor(3));
  CHECK(ks_track_low(4) == 7 && ks_track_high(4) == 1 && ks_track_anchor(4) == 0, "class 4 L %u H %u",
        ks_track_low(4), ks_track_high(4));
  CHECK(!ks_track_pending(3) && !ks_track_pending(4) && ks_cal_frames() == 1, "pending below the minimum");

  /* not level, weight 0 */
  CHECK(ks_cal_count_frame_tracked(0, weak, 3, 3, 0x000, 4, 0, 0x100) == 0, "read not level");
  CHECK(ks_cal_total(3) == 32768 && ks_cal_total(4) == 32768 && ks_track_low(3) == 10 && ks_track_low(4) == 7 &&
            ks_cal_frames() == 2,
        "a read not level or of weight 0 counted");
  CHECK(ks_cal_count_frame_tracked(0, weak, 40, 0, 0x100, 4, 2, 0x100) == 0, "weight 0 with a class out of range");

  /* reads at another offset: A stays, and pattern counts only at T */
  CHECK(ks_cal_count_frame_tracked(0, weak, 3, 3, 0x1EC, 5, 3, 0x1EC) == 0, "reads at -20");
  CHECK(ks_track_low(3) == 10 && ks_track_high(3) == 5 && ks_track_anchor(3) == 0, "read at -20 added to A = 0");
  CHECK(ks_track_low(5) == 7 && ks_track_high(5) == 1 && ks_track_anchor(5) == -20, "A of class 5 set at -20");
  CHECK(ks_cal_total(3) == 32768 && ks_cal_total(5) == 0, "pattern counts of reads away from T");

  /* pattern counts at T = -8 only */
  ks_track_write_offset(6, -8);
  ks_cal_count_frame_tracked(0, weak, 6, 3, 0x1F8, 6, 3, 0x0F8);
  CHECK(ks_cal_total(6) == 32768 && ks_cal_count(6, 5, 0) == 6, "pattern counts of level -8 only");
  CHECK(ks_track_low(6) == 10 && ks_track_anchor(6) == -8, "class 6 L %u", ks_track_low(6));

  /* both replicas in one class, A first */
  ks_track_clear();
  CHECK(ks_track_low(3) == 0 && ks_track_anchor(3) == KS_TRACK_UNSET && ks_track_offset(6) == -8, "clear");
  ks_cal_count_frame_tracked(0, weak, 7, 3, 0x1EC, 7, 3, 0x1EC);
  CHECK(ks_track_low(7) == 17 && ks_track_high(7) == 6 && ks_track_anchor(7) == -20, "both replicas at -20");
  ks_cal_count_frame_tracked(0, weak, 8, 3, 0x100, 8, 3, 0x1EC);
  CHECK(ks_track_low(8) == 10 && ks_track_high(8) == 5 && ks_track_anchor(8) == 0, "A at 0 then B at -20");
  ks_cal_count_frame_tracked(0, weak, 9, 0, 0x100, 9, 3, 0x1EC);
  CHECK(ks_track_low(9) == 7 && ks_track_anchor(9) == -20, "B alone sets A");

  /* move decisions, both replicas add in the frame that reaches the minimum */
  ks_track_params(16, 16, 2, 16, 64);
  ks_cal_count_frame_tracked(0, weak, 10, 3, 0x100, 11, 3, 0x100);
  CHECK(!ks_track_pending(10) && !ks_track_pending(11), "pending below 16");
  ks_cal_count_frame_tracked(0, weak, 11, 3, 0x100, 11, 3, 0x100);
  CHECK(ks_track_pending(11) && ks_track_low(11) == 7 + 17 && ks_track_high(11) == 1 + 6, "class 11 L %u H %u",
        ks_track_low(11), ks_track_high(11));
  ks_cal_count_frame_tracked(0, weak, 10, 3, 0x100, 11, 3, 0x100);
  CHECK(ks_track_pending(10) && ks_track_low(10) == 20 && ks_track_low(11) == 24,
        "pending class added to, or 30 not pending");
  CHECK(ks_cal_total(11) == 4 * 32768 && ks_cal_frames() == 11, "pending class stopped its pattern counts");
  ks_cal_count_frame_tracked(0, plain, 12, 3, 0x100, 12, 3, 0x100);
  CHECK(ks_track_anchor(12) == 0 && ks_track_low(12) == 0 && !ks_track_pending(12), "zero counts below 16");
  ks_track_params(0, 16, 2, 16, 64);
  ks_cal_count_frame_tracked(0, plain, 12, 3, 0x100, 12, 3, 0x100);
  CHECK(!ks_track_pending(12), "minimum 0 stores 1");
  ks_cal_count_frame_tracked(0, weak, 12, 0, 0x100, 12, 3, 0x100);
  CHECK(ks_track_pending(12), "8 at a minimum of 1");

  /* release 1.0's call ignores the enable */
  ks_track_params(1000, 16, 2, 16, 64);
  ks_cal_count_frame(0, weak, 13, 3, 13, 3);
  CHECK(ks_cal_total(13) == 2 * 32768 && ks_track_low(13) == 0 && ks_track_anchor(13) == KS_TRACK_UNSET,
        "ks_cal_count_frame with tracking enabled");

  /* cancels */
  ks_track_enable(0);
  CHECK(!ks_track_pending(10) && !ks_track_pending(11) && ks_track_low(11) == 24 && ks_track_anchor(11) == 0 &&
            ks_track_offset(6) == -8,
        "disable cancels moves and keeps L H A T");
  ks_cal_count_frame_tracked(0, weak, 11, 3, 0x100, 11, 3, 0x100);
  CHECK(ks_track_low(11) == 24, "disabled tracking added");
  ks_track_enable(1);
  ks_track_params(16, 16, 2, 16, 64);
  ks_cal_count_frame_tracked(0, weak, 10, 3, 0x100, 11, 3, 0x100);
  CHECK(ks_track_pending(10) && ks_track_pending(11), "added classes above the minimum not pending");
  ks_track_enable(0);
  ks_track_enable(1);
  ks_cal_count_frame_tracked(0, weak, 15, 3, 0x100, 15, 3, 0x100);
  CHECK(!ks_track_pending(11) && ks_track_pending(15), "only classes added to are decided");
  ks_track_params(0x1000000 + 0x10010, 16, 2, 16, 64);
  ks_cal_count_frame_tracked(0, weak, 11, 3, 0x100, 11, 3, 0x100);
  CHECK(!ks_track_pending(11) && ks_track_low(11) == 24 + 7 + 17, "minimum of 0x10010 taken from 24 bits");
  ks_track_params(16, 16, 2, 16, 64);
  ks_cal_count_frame_tracked(0, weak, 10, 3, 0x100, 11, 3, 0x100);
  ks_track_write_offset(10, 5);
  CHECK(!ks_track_pending(10) && ks_track_low(10) == 0 && ks_track_anchor(10) == KS_TRACK_UNSET &&
            ks_track_offset(10) == 5 && ks_track_pending(11),
        "write of T[10]");
  ks_track_write_offset(10, 0x1FE);
  CHECK(ks_track_offset(10) == -2, "T is 8 bits signed");
  ks_cal_clear();
  CHECK(!ks_track_pending(11) && ks_track_low(11) == 0 && ks_track_anchor(11) == KS_TRACK_UNSET &&
            ks_track_offset(6) == -8 && ks_track_enabled(),
        "CLEAR");

  /* held frames are added at the end of the derivation, by the rules then */
  ks_cal_derive_start();
  ks_cal_derive_take();
  ks_cal_count_frame_tracked(0, weak, 3, 3, 0x100, 3, 0, 0);
  CHECK(ks_track_low(3) == 0 && ks_cal_total(3) == 0, "held frame added early");
  ks_track_write_offset(3, -20);
  ks_cal_derive_end();
  CHECK(ks_track_low(3) == 10 && ks_track_anchor(3) == 0 && ks_cal_total(3) == 0 && ks_cal_frames() == 1,
        "held frame at the end, class 3 L %u total %u", ks_track_low(3), ks_cal_total(3));

  /* saturation at 2^24 - 1 */
  ks_track_set(14, 0xFFFFF8, 0xFFFFFC, 0);
  ks_cal_count_frame_tracked(0, weak, 14, 3, 0x100, 14, 0, 0);
  CHECK(ks_track_low(14) == 0xFFFFFF && ks_track_high(14) == 0xFFFFFF && ks_track_pending(14),
        "L and H saturate");

  ks_track_reset();
  CHECK(!ks_track_enabled() && ks_track_offset(6) == 0 && ks_track_low(3) == 0 && !ks_track_pending(14) &&
            ks_track_moves() == 0,
        "tracking reset");
  ks_cal_reset();
  ks_frame_free(plain);
  ks_frame_free(weak);
}

static void test_track_move(void) {
  ks_code_load_default(0);
  ks_cal_reset();
  int weak = clean_frame(62);
  int next = set_patterns(weak, 0, 0, 6, 5, 0);
  next = set_patterns(weak, 0, next, 4, 2, 1);
  next = set_patterns(weak, 0, next, 3, 4, 1);
  set_patterns(weak, 0, next, 2, 3, 0);

  /* L 10, H 5 at A = -20: d = 26 - 18 = 8, step (8 x 16) >> 5 = 4, N = -24 */
  ks_track_enable(1);
  ks_track_params(15, 16, 2, 16, 64);
  ks_cal_count_frame_tracked(0, weak, 3, 3, 0x1EC, 4, 3, 0x100);
  ks_cal_count_frame_tracked(0, weak, 4, 3, 0x100, 4, 0, 0);
  CHECK(ks_track_pending(3) && ks_track_pending(4) && ks_track_decision(3) == -24 && ks_track_decision(4) == -4,
        "decisions %d and %d", ks_track_decision(3), ks_track_decision(4));
  CHECK(ks_track_move(5) == -1, "move of a class with none pending");
  ks_cal_count_frame_tracked(0, weak, 3, 3, 0x100, 3, 0, 0);
  CHECK(ks_cal_total(3) == 32768 && ks_track_low(3) == 10, "pending class 3 at T");

  /* a move that changes T waits for a derivation */
  ks_cal_derive_start();
  CHECK(ks_track_move(3) == -1 && ks_track_pending(3) && ks_track_offset(3) == 0, "move during a derivation");
  ks_cal_derive_take();
  ks_cal_derive_end();
  ks_llr_table_set(3, 5, 9);
  ks_llr_table_set(4, 5, 9);
  CHECK(ks_track_move(3) == 1, "move of class 3");
  CHECK(ks_track_offset(3) == -24 && ks_track_moves() == 1 && !ks_track_pending(3) && ks_track_low(3) == 0 &&
            ks_track_high(3) == 0 && ks_track_anchor(3) == KS_TRACK_UNSET,
        "class 3 after its move");
  CHECK(ks_cal_total(3) == 0 && ks_llr_table_get(3, 5) == ks_llr_default_entry(5), "pattern counts or entries kept");
  CHECK(ks_cal_total(4) == 2 * 32768 && ks_llr_table_get(4, 5) == 9, "class 4 changed by the move of class 3");

  /* N == T: counts cleared, nothing else */
  ks_track_params(15, 16, 8, 16, 64);
  ks_track_write_offset(4, -4);
  ks_cal_count_frame_tracked(0, weak, 4, 3, 0x1FC, 4, 0, 0);
  CHECK(ks_track_pending(4) && ks_track_decision(4) == -4, "decision inside the dead band");
  CHECK(ks_track_move(4) == 0 && ks_track_offset(4) == -4 && ks_track_moves() == 1 && !ks_track_pending(4) &&
            ks_track_low(4) == 0 && ks_track_anchor(4) == KS_TRACK_UNSET,
        "move to the same offset");
  CHECK(ks_cal_total(4) == 3 * 32768 && ks_llr_table_get(4, 5) == 9, "counts or entries of a move to the same offset");

  /* a step of 0 away from T still moves */
  ks_cal_count_frame_tracked(0, weak, 4, 3, 0x1F0, 4, 0, 0);
  CHECK(ks_track_decision(4) == -16 && ks_track_move(4) == 1 && ks_track_offset(4) == -16 && ks_track_moves() == 2,
        "step 0 from A = -16 with T = -4");

  /* clamp at the limit */
  ks_track_params(15, 255, 0, 127, 10);
  ks_cal_count_frame_tracked(0, weak, 4, 3, 0x1F0, 4, 0, 0);
  CHECK(ks_track_decision(4) == -10 && ks_track_move(4) == 1 && ks_track_offset(4) == -10, "clamp at -10");
  ks_track_set(4, 0, 5, -10);
  CHECK(ks_track_decision(4) == 10, "zero L from -10 with step limit 127");

  ks_cal_reset();
  CHECK(ks_track_offset(3) == 0 && ks_track_moves() == 0 && !ks_track_enabled(), "reset after moves");
  ks_llr_table_default(3);
  ks_llr_table_default(4);
  ks_frame_free(weak);
}

int ks_model_selftest(void) {
  errors = 0;
  test_crc();
  test_default_code();
  test_commit_checks();
  test_encoder();
  test_channels();
  test_merge();
  test_decoder();
  test_status();
  test_cal_arithmetic();
  test_cal_derive();
  test_cal_count();
  test_track_arithmetic();
  test_sense_offsets();
  test_track_count();
  test_track_move();
  return errors;
}
