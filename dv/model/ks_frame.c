#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ks_frame.h"

static ks_frame_t **frames = NULL;
static int frame_capacity = 0;

/* strobe delta, tlc sigma ratio, tlc drift, burst start, burst length, erased zeros, eb/n0,
   offset step, all in thousandths of the level distance where they are voltages */
static int channel_config[8] = {350, 1200, -400, 0, 256, 0, 1, 10};

int ks_channel_set(int which, int value) {
  if (which < 0 || which > KS_CFG_OFFSET_STEP) return -1;
  channel_config[which] = value;
  return 0;
}

int ks_channel_get(int which) {
  if (which < 0 || which > KS_CFG_OFFSET_STEP) return 0;
  return channel_config[which];
}

ks_frame_t *ks_frame_get(int handle) {
  if (handle < 0 || handle >= frame_capacity) return NULL;
  return frames[handle];
}

static void frame_release(ks_frame_t *frame) {
  free(frame->codeword);
  for (int r = 0; r < 2; r++) {
    free(frame->key[r]);
    for (int p = 0; p < 3; p++) free(frame->plane[r][p]);
  }
  free(frame->llr);
  free(frame->posterior);
  free(frame->decoded);
  free(frame);
}

int ks_frame_free(int handle) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return -1;
  frame_release(frame);
  frames[handle] = NULL;
  return 0;
}

void ks_frame_free_all(void) {
  for (int h = 0; h < frame_capacity; h++) {
    if (frames[h]) frame_release(frames[h]);
    frames[h] = NULL;
  }
}

static void refresh_key(ks_frame_t *frame, int replica) {
  int *locator = frame->locator[replica];
  ks_key_stream(ks_locator_seed(locator[0], locator[1], locator[2], locator[3]),
                frame->key[replica], frame->n);
}

int ks_frame_new_data(int code_slot, unsigned int seed) {
  ks_code_t *code = ks_code_get(code_slot);
  if (!code || !code->valid) return -1;

  int handle = 0;
  while (handle < frame_capacity && frames[handle]) handle++;
  if (handle == frame_capacity) {
    int capacity = frame_capacity ? frame_capacity * 2 : 64;
    ks_frame_t **grown = (ks_frame_t **)realloc(frames, sizeof(*frames) * (size_t)capacity);
    if (!grown) return -1;
    for (int h = frame_capacity; h < capacity; h++) grown[h] = NULL;
    frames = grown;
    frame_capacity = capacity;
  }

  ks_frame_t *frame = (ks_frame_t *)calloc(1, sizeof(*frame));
  if (!frame) return -1;
  frame->code_slot = code_slot;
  frame->z = code->z;
  frame->mb = code->mb;
  frame->nb = code->nb;
  frame->n = code->nb * code->z;
  frame->k = (code->nb - code->mb) * code->z;
  frame->seed = seed;
  size_t n = (size_t)frame->n;
  frame->codeword = (uint8_t *)calloc(n, 1);
  for (int r = 0; r < 2; r++) {
    frame->key[r] = (uint8_t *)calloc(n, 1);
    for (int p = 0; p < 3; p++) frame->plane[r][p] = (uint8_t *)calloc(n, 1);
  }
  frame->llr = (int8_t *)calloc(n, sizeof(int8_t));
  frame->posterior = (int16_t *)calloc(n, sizeof(int16_t));
  frame->decoded = (uint8_t *)calloc(n, 1);
  frames[handle] = frame;

  /* default locators on two different channels */
  uint32_t h = (uint32_t)ks_mix(seed ^ 0x10CA7012ull);
  frame->locator[0][0] = (int)(h & 7);
  frame->locator[0][1] = (int)((h >> 3) & 3);
  frame->locator[0][2] = (int)((h >> 5) & 0xFFF);
  frame->locator[0][3] = (int)((h >> 17) & 0xFF);
  frame->locator[1][0] = (int)((frame->locator[0][0] + 1 + ((h >> 25) % 7)) & 7);
  frame->locator[1][1] = (int)((h >> 28) & 3);
  frame->locator[1][2] = (frame->locator[0][2] + 0x301) & 0xFFF;
  frame->locator[1][3] = frame->locator[0][3];
  refresh_key(frame, 0);
  refresh_key(frame, 1);

  /* random data, crc in the last four bytes */
  ks_rng_t rng;
  ks_rng_seed(&rng, ((uint64_t)seed << 8) ^ 0xDA7Aull);
  int bytes = frame->k / 8;
  for (int b = 0; b < bytes - 4; b++) {
    int value = (int)(ks_rng_next(&rng) >> 56);
    for (int j = 0; j < 8; j++) frame->codeword[8 * b + j] = (uint8_t)((value >> j) & 1);
  }
  ks_frame_seal_crc(frame);
  ks_code_encode(code, frame->codeword);
  return handle;
}

void ks_frame_seal_crc(ks_frame_t *frame) {
  int bytes = frame->k / 8;
  uint32_t crc = 0xFFFFFFFFu;
  for (int b = 0; b < bytes - 4; b++) crc = ks_crc32c_byte(crc, ks_frame_data_byte_of(frame->codeword, b));
  crc = ~crc;
  for (int i = 0; i < 4; i++) {
    int value = (int)((crc >> (8 * i)) & 0xFF);
    for (int j = 0; j < 8; j++) frame->codeword[8 * (bytes - 4 + i) + j] = (uint8_t)((value >> j) & 1);
  }
}

int ks_frame_data_byte_of(const uint8_t *bits, int index) {
  int value = 0;
  for (int j = 0; j < 8; j++) value |= bits[8 * index + j] << j;
  return value;
}

int ks_frame_set_data_byte(int handle, int index, int value) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || index < 0 || index >= frame->k / 8) return -1;
  for (int j = 0; j < 8; j++) frame->codeword[8 * index + j] = (uint8_t)((value >> j) & 1);
  return 0;
}

int ks_frame_encode(int handle) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return -1;
  return ks_code_encode(ks_code_get(frame->code_slot), frame->codeword);
}

int ks_frame_locator(int handle, int replica, int channel, int die, int block, int page) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1) return -1;
  frame->locator[replica][0] = channel;
  frame->locator[replica][1] = die;
  frame->locator[replica][2] = block;
  frame->locator[replica][3] = page;
  refresh_key(frame, replica);
  return 0;
}

int ks_frame_locator_field(int handle, int replica, int field) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1 || field < 0 || field > 3) return -1;
  return frame->locator[replica][field];
}

/* channel */

static double noise_sigma(const ks_frame_t *frame, int snr_mdb) {
  double snr = pow(10.0, snr_mdb / 10000.0);
  double rate = channel_config[KS_CFG_RATE_IN_SNR] ? (double)frame->k / frame->n : 1.0;
  return sqrt(1.0 / (2.0 * rate * snr));
}

static double offset_of(int offsets, int lsb) {
  return (int8_t)((offsets >> lsb) & 0xFF) * (channel_config[KS_CFG_OFFSET_STEP] / 1000.0);
}

int ks_frame_read(int handle, int replica, int channel_kind, int snr_mdb, int offsets,
                  unsigned int seed) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1) return -1;
  int n = frame->n;
  uint8_t *hard = frame->plane[replica][KS_PLANE_HARD];
  uint8_t *strobe1 = frame->plane[replica][KS_PLANE_STROBE1];
  uint8_t *strobe2 = frame->plane[replica][KS_PLANE_STROBE2];
  const uint8_t *key = frame->key[replica];
  double sigma = noise_sigma(frame, snr_mdb);
  double delta = channel_config[KS_CFG_STROBE_DELTA] / 1000.0;
  double threshold = offset_of(offsets, 16);
  double threshold1 = offset_of(offsets, 8) - delta;
  double threshold2 = offset_of(offsets, 0) + delta;
  double ratio = channel_config[KS_CFG_TLC_SIGMA_RATIO] / 1000.0;
  double drift = channel_config[KS_CFG_TLC_DRIFT] / 1000.0;
  int burst_start = channel_config[KS_CFG_BURST_START];
  int burst_end = burst_start + channel_config[KS_CFG_BURST_LENGTH];
  ks_rng_t rng;
  ks_rng_seed(&rng, ((uint64_t)seed << 20) ^ ((uint64_t)frame->seed << 1) ^ (uint64_t)replica ^
                        0x5E45Eull);

  if (channel_kind == KS_CH_ERASED) {
    memset(hard, 1, (size_t)n);
    memset(strobe1, 1, (size_t)n);
    memset(strobe2, 1, (size_t)n);
    for (int i = 0; i < channel_config[KS_CFG_ERASED_ZEROS] && i < n; i++) {
      int bit = (int)ks_rng_below(&rng, (uint32_t)n);
      hard[bit] = 0;
      strobe1[bit] = 0;
    }
    return 0;
  }

  for (int bit = 0; bit < n; bit++) {
    /* the cell holds the scrambled bit, or another page's bit when misdirected */
    int stored;
    if (channel_kind == KS_CH_MISDIRECTED)
      stored = (int)(ks_rng_next(&rng) >> 63);
    else
      stored = frame->codeword[bit] ^ key[bit];
    if (channel_kind == KS_CH_BURST && bit >= burst_start && bit < burst_end)
      stored = (int)(ks_rng_next(&rng) >> 63);

    double level = stored ? -1.0 : 1.0;
    double y;
    if (channel_kind == KS_CH_CLEAN)
      y = level;
    else if (channel_kind == KS_CH_TLC)
      y = level + drift + (stored ? ratio * sigma : sigma) * ks_rng_gauss(&rng);
    else
      y = level + sigma * ks_rng_gauss(&rng);

    hard[bit] = (uint8_t)(y < threshold);
    strobe1[bit] = (uint8_t)(y < threshold1);
    strobe2[bit] = (uint8_t)(y < threshold2);
  }
  return 0;
}

int ks_frame_new(int code_slot, int channel_kind, int snr_mdb, unsigned int seed) {
  int handle = ks_frame_new_data(code_slot, seed);
  if (handle < 0) return handle;
  ks_frame_read(handle, 0, channel_kind, snr_mdb, 0, seed);
  ks_frame_read(handle, 1, channel_kind, snr_mdb, 0, seed);
  return handle;
}

int ks_frame_set_plane_word(int handle, int replica, int plane, int word_index, unsigned int value) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1 || plane < 0 || plane > 2) return -1;
  if (word_index < 0 || word_index * 32 >= frame->n) return -1;
  for (int b = 0; b < 32; b++) frame->plane[replica][plane][word_index * 32 + b] = (uint8_t)((value >> b) & 1);
  return 0;
}

static unsigned int pack_word(const uint8_t *bits, int n, int word_index) {
  if (word_index < 0 || word_index * 32 >= n) return 0;
  unsigned int value = 0;
  for (int b = 0; b < 32; b++) value |= (unsigned int)bits[word_index * 32 + b] << b;
  return value;
}

unsigned int ks_frame_plane_word(int handle, int replica, int plane, int word_index) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1 || plane < 0 || plane > 2) return 0;
  return pack_word(frame->plane[replica][plane], frame->n, word_index);
}

unsigned int ks_frame_codeword_word(int handle, int word_index) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return 0;
  return pack_word(frame->codeword, frame->n, word_index);
}

int ks_frame_data_byte(int handle, int index) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || index < 0 || index >= frame->k / 8) return -1;
  return ks_frame_data_byte_of(frame->codeword, index);
}

int ks_frame_pattern_of(const ks_frame_t *frame, int replica, int bit) {
  int k = frame->key[replica][bit];
  return ((frame->plane[replica][KS_PLANE_HARD][bit] ^ k)) |
         ((frame->plane[replica][KS_PLANE_STROBE1][bit] ^ k) << 1) |
         ((frame->plane[replica][KS_PLANE_STROBE2][bit] ^ k) << 2);
}

int ks_frame_pattern(int handle, int replica, int bit_index) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1 || bit_index < 0 || bit_index >= frame->n) return -1;
  return ks_frame_pattern_of(frame, replica, bit_index);
}

int ks_frame_zero_count(int handle, int replica) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1) return -1;
  int zeros = 0;
  for (int bit = 0; bit < frame->n; bit++) zeros += !frame->plane[replica][KS_PLANE_HARD][bit];
  return zeros;
}

int ks_frame_syndrome_weight(int handle, int replica) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1) return -1;
  uint8_t *hard = (uint8_t *)malloc((size_t)frame->n);
  if (!hard) return -1;
  for (int bit = 0; bit < frame->n; bit++)
    hard[bit] = frame->plane[replica][KS_PLANE_HARD][bit] ^ frame->key[replica][bit];
  int weight = ks_code_syndrome_weight(ks_code_get(frame->code_slot), hard);
  free(hard);
  return weight;
}

int ks_frame_bit_errors(int handle, int replica) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1) return -1;
  int errors = 0;
  for (int bit = 0; bit < frame->n; bit++)
    errors += (frame->plane[replica][KS_PLANE_HARD][bit] ^ frame->key[replica][bit]) != frame->codeword[bit];
  return errors;
}

unsigned int ks_crc32c_frame(int handle) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame) return 0;
  uint32_t crc = 0xFFFFFFFFu;
  for (int b = 0; b < frame->k / 8 - 4; b++) crc = ks_crc32c_byte(crc, ks_frame_data_byte_of(frame->codeword, b));
  return ~crc;
}
