#include <math.h>
#include <string.h>

#include "ks_internal.h"

/* splitmix64 and xoshiro256** */

uint64_t ks_mix(uint64_t value) {
  uint64_t z = value + 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

void ks_rng_seed(ks_rng_t *rng, uint64_t seed) {
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) {
    x += 0x9E3779B97F4A7C15ull;
    rng->s[i] = ks_mix(x);
  }
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t ks_rng_next(ks_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

uint32_t ks_rng_below(ks_rng_t *rng, uint32_t limit) {
  return (uint32_t)(((ks_rng_next(rng) >> 32) * (uint64_t)limit) >> 32);
}

double ks_rng_uniform(ks_rng_t *rng) {
  return (double)(ks_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

/* Box-Muller, one draw per call so that the sequence depends only on the count of calls */
double ks_rng_gauss(ks_rng_t *rng) {
  double u1 = 1.0 - ks_rng_uniform(rng);
  double u2 = ks_rng_uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

unsigned int ks_random(unsigned int seed, unsigned int index) {
  return (unsigned int)(ks_mix(((uint64_t)seed << 32) | index) >> 32);
}

/* crc-32c */

unsigned int ks_crc32c_byte(unsigned int crc, int byte) {
  crc ^= (unsigned int)(byte & 0xFF);
  for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (0x82F63B78u & (0u - (crc & 1u)));
  return crc;
}

uint32_t ks_crc32c_buffer(uint32_t crc, const uint8_t *bytes, int length) {
  static uint32_t table[256];
  static int ready = 0;
  if (!ready) {
    for (int i = 0; i < 256; i++) table[i] = ks_crc32c_byte(0, i);
    ready = 1;
  }
  for (int i = 0; i < length; i++) crc = (crc >> 8) ^ table[(crc ^ bytes[i]) & 0xFF];
  return crc;
}

unsigned int ks_crc32c_string(const char *text) {
  if (!text) return 0;
  return ~ks_crc32c_buffer(0xFFFFFFFFu, (const uint8_t *)text, (int)strlen(text));
}

/* scrambler key stream */

uint64_t ks_locator_seed(int channel, int die, int block, int page) {
  return (0x4B53ull << 48) | ((uint64_t)(channel & 0xFF) << 40) |
         ((uint64_t)(die & 0xFF) << 32) | ((uint64_t)(block & 0xFFFF) << 16) |
         (uint64_t)(page & 0xFFFF);
}

void ks_key_stream(uint64_t seed, uint8_t *key, int n) {
  uint64_t x = seed;
  for (int w = 0; w * 64 < n; w++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    for (int b = 0; b < 64 && w * 64 + b < n; b++) key[w * 64 + b] = (uint8_t)((x >> b) & 1);
  }
}
