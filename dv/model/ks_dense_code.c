#include "ks_internal.h"

#ifdef __cplusplus
extern "C" {
#endif
int ks_code_make_dense(int slot, int z, int mb, int nb, int degree, int parity, int seed);
#ifdef __cplusplus
}
#endif

/*
 * Codes whose columns all hold `degree` circulants, for the ingest's syndrome accumulator. With
 * parity set, the last mb columns form the dual diagonal of the other test codes instead, so
 * frames can be encoded and decoded, and only the information columns take `degree`.
 */
int ks_code_make_dense(int slot, int z, int mb, int nb, int degree, int parity, int seed) {
  ks_code_t *code = ks_code_get(slot);
  int shift[KS_MAX_MB][KS_MAX_NB];
  int layer_rows[KS_MAX_MB];
  int row_degree[KS_MAX_MB];
  int kb = parity ? nb - mb : nb;
  ks_rng_t rng;

  if (!code || (z != 128 && z != 256) || mb < 2 || mb > KS_MAX_MB || nb > KS_MAX_NB ||
      degree < 1 || degree > mb || kb < 1)
    return -1;
  ks_rng_seed(&rng, ((uint64_t)(unsigned)seed << 20) ^ ((uint64_t)degree << 8) ^ 0xDE45Eull);

  for (int r = 0; r < KS_MAX_MB; r++) {
    row_degree[r] = 0;
    for (int c = 0; c < KS_MAX_NB; c++) shift[r][c] = -1;
  }

  /* dual diagonal with a weight-3 first parity column */
  if (parity) {
    int s = 1 + (int)ks_rng_below(&rng, (uint32_t)(z - 1));
    if (mb == 2) {
      shift[0][kb] = s;
    } else {
      shift[0][kb] = s;
      shift[mb / 2][kb] = 0;
      shift[mb - 1][kb] = s;
    }
    for (int j = 1; j < mb; j++) {
      shift[j - 1][kb + j] = 0;
      shift[j][kb + j] = 0;
    }
    for (int r = 0; r < mb; r++)
      for (int c = kb; c < nb; c++) row_degree[r] += shift[r][c] >= 0;
  }

  /* each column takes the least used rows, ties broken at random */
  for (int c = 0; c < kb; c++) {
    for (int k = 0; k < degree; k++) {
      int best = -1;
      int ties = 0;
      for (int r = 0; r < mb; r++) {
        if (shift[r][c] >= 0) continue;
        if (best < 0 || row_degree[r] < row_degree[best]) {
          best = r;
          ties = 1;
        } else if (row_degree[r] == row_degree[best] && ks_rng_below(&rng, (uint32_t)++ties) == 0) {
          best = r;
        }
      }
      shift[best][c] = (int)ks_rng_below(&rng, (uint32_t)z);
      row_degree[best]++;
    }
  }

  for (int l = 0; l < mb; l++) layer_rows[l] = l;
  return ks_code_from_matrix(code, z, mb, nb, shift, layer_rows, 1, &rng);
}
