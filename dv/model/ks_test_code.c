#include <string.h>

#include "ks_internal.h"

static void clear_matrix(int shift[KS_MAX_MB][KS_MAX_NB]) {
  for (int r = 0; r < KS_MAX_MB; r++)
    for (int c = 0; c < KS_MAX_NB; c++) shift[r][c] = -1;
}

/* dual-diagonal parity in the last mb columns; Mb = 2 takes a weight-1 first column */
static void add_parity(int shift[KS_MAX_MB][KS_MAX_NB], int mb, int nb, int z, ks_rng_t *rng) {
  int kb = nb - mb;
  int s = 1 + (int)ks_rng_below(rng, (uint32_t)(z - 1));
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
}

static int row_degree(int shift[KS_MAX_MB][KS_MAX_NB], int r, int nb) {
  int d = 0;
  for (int c = 0; c < nb; c++) d += shift[r][c] >= 0;
  return d;
}

/* put column c in `degree` distinct rows, preferring the emptiest rows below max_row_degree */
static int spread_column(int shift[KS_MAX_MB][KS_MAX_NB], int c, int degree, int mb, int nb, int z,
                         int max_row_degree, ks_rng_t *rng) {
  for (int k = 0; k < degree; k++) {
    int best = -1;
    int best_degree = 0;
    int ties = 0;
    for (int r = 0; r < mb; r++) {
      if (shift[r][c] >= 0) continue;
      int d = row_degree(shift, r, nb);
      if (d >= max_row_degree) continue;
      if (best < 0 || d < best_degree) {
        best = r;
        best_degree = d;
        ties = 1;
      } else if (d == best_degree && ks_rng_below(rng, (uint32_t)++ties) == 0) {
        best = r;
      }
    }
    if (best < 0) return k;
    shift[best][c] = (int)ks_rng_below(rng, (uint32_t)z);
  }
  return degree;
}

static void random_shifts(int shift[KS_MAX_MB][KS_MAX_NB], int rows[], int count, int c, int z,
                          ks_rng_t *rng) {
  for (int k = 0; k < count; k++) shift[rows[k]][c] = (int)ks_rng_below(rng, (uint32_t)z);
}

/* reorder each layer after the first so that it reads the columns it shares with the layer before
   it in the reverse of that layer's order, ahead of its other columns */
static int adverse_order(ks_code_t *code) {
  uint32_t *schedule = code->image + KS_IMG_SCHEDULE;
  for (int l = 1; l < code->mb; l++) {
    int previous = code->layer_start[l - 1];
    int previous_degree = code->layer_start[l] - previous;
    int start = code->layer_start[l];
    int degree = code->layer_start[l + 1] - start;
    uint32_t words[KS_MAX_NB];
    int rank[KS_MAX_NB];
    for (int i = 0; i < degree; i++) {
      words[i] = schedule[start + i] & ~0x800000u;
      rank[i] = previous_degree + i;
      for (int p = 0; p < previous_degree; p++) {
        if (((schedule[previous + p] >> 8) & 0xFF) == ((words[i] >> 8) & 0xFF))
          rank[i] = previous_degree - 1 - p;
      }
    }
    for (int i = 1; i < degree; i++) {
      for (int j = i; j > 0 && rank[j] < rank[j - 1]; j--) {
        int t = rank[j];
        rank[j] = rank[j - 1];
        rank[j - 1] = t;
        uint32_t w = words[j];
        words[j] = words[j - 1];
        words[j - 1] = w;
      }
    }
    for (int i = 0; i < degree; i++)
      schedule[start + i] = words[i] | (i == degree - 1 ? 0x800000u : 0u);
  }
  return ks_code_parse(code);
}

int ks_code_make_test(int slot, int kind, int seed) {
  ks_code_t *code = ks_code_get(slot);
  if (!code) return -1;
  int z = (kind & KS_TEST_Z256) ? 256 : 128;
  int shift[KS_MAX_MB][KS_MAX_NB];
  int layer_rows[KS_MAX_MB];
  int mb;
  int nb;
  int order = 1;
  ks_rng_t rng;

  ks_rng_seed(&rng, ((uint64_t)(unsigned)(kind & ~KS_TEST_ADVERSE) << 32) ^ (uint32_t)seed ^ 0x7E57C0DEull);
  clear_matrix(shift);

  switch (kind & 0xFF) {
    case KS_TEST_SMALL:
      mb = 4;
      nb = 12;
      add_parity(shift, mb, nb, z, &rng);
      for (int c = 0; c < nb - mb; c++) spread_column(shift, c, 2, mb, nb, z, 64, &rng);
      break;

    case KS_TEST_TRIPLE_LAYER: {
      /* columns 0-3 in layers 0, 1, 2 and columns 4-7 in layers 1, 2, 3, read right after their write */
      mb = 4;
      nb = 16;
      add_parity(shift, mb, nb, z, &rng);
      int first[3] = {0, 1, 2};
      int second[3] = {1, 2, 3};
      for (int c = 0; c < 4; c++) random_shifts(shift, first, 3, c, z, &rng);
      for (int c = 4; c < 8; c++) random_shifts(shift, second, 3, c, z, &rng);
      for (int c = 8; c < nb - mb; c++) spread_column(shift, c, 2, mb, nb, z, 64, &rng);
      order = 3;
      break;
    }

    case KS_TEST_MB2:
      mb = 2;
      nb = 12;
      add_parity(shift, mb, nb, z, &rng);
      for (int c = 0; c < nb - mb; c++) spread_column(shift, c, 2, mb, nb, z, 64, &rng);
      order = 3;
      break;

    case KS_TEST_MIXED_DEGREE: {
      /* rows 0 and 2 of degree 64, rows 1 and 3 of degree 4, in that layer order */
      mb = 4;
      nb = 66;
      int kb = nb - mb;
      add_parity(shift, mb, nb, z, &rng);
      for (int c = 0; c < kb; c++) shift[0][c] = (int)ks_rng_below(&rng, (uint32_t)z);
      for (int c = 0; c < kb - 1; c++) shift[2][c] = (int)ks_rng_below(&rng, (uint32_t)z);
      int picked = 0;
      while (picked < 2) {
        int c = (int)ks_rng_below(&rng, (uint32_t)kb);
        if (shift[1][c] < 0) {
          shift[1][c] = (int)ks_rng_below(&rng, (uint32_t)z);
          picked++;
        }
      }
      picked = 0;
      while (picked < 2) {
        int c = (int)ks_rng_below(&rng, (uint32_t)kb);
        if (shift[3][c] < 0) {
          shift[3][c] = (int)ks_rng_below(&rng, (uint32_t)z);
          picked++;
        }
      }
      order = 3;
      break;
    }

    case KS_TEST_COL_DEGREE16: {
      mb = 16;
      nb = 24;
      add_parity(shift, mb, nb, z, &rng);
      for (int r = 0; r < mb; r++) shift[r][0] = (int)ks_rng_below(&rng, (uint32_t)z);
      for (int c = 1; c < nb - mb; c++)
        spread_column(shift, c, 2 + (int)ks_rng_below(&rng, 2), mb, nb, z, 64, &rng);
      order = 3;
      break;
    }

    case KS_TEST_RANDOM: {
      mb = 2 + (int)ks_rng_below(&rng, 15);
      int parity = (mb == 2 ? 1 : 3) + 2 * (mb - 1);
      int budget = KS_MAX_E - parity;
      int kb_limit = KS_MAX_NB - mb;
      int kb = 1 + (int)ks_rng_below(&rng, (uint32_t)kb_limit);
      nb = mb + kb;
      add_parity(shift, mb, nb, z, &rng);
      for (int c = 0; c < kb; c++) {
        int remaining_columns = kb - c - 1;
        int spare = budget - remaining_columns;
        int top = mb < 16 ? mb : 16;
        if (top > spare) top = spare;
        if (top < 1) top = 1;
        int degree = 1 + (int)ks_rng_below(&rng, (uint32_t)(top < 6 ? top : 6));
        int got = spread_column(shift, c, degree, mb, nb, z, 64, &rng);
        if (got == 0) {
          nb = mb + c;
          break;
        }
        budget -= got;
      }
      if (nb != mb + kb) {
        /* fewer columns fitted: rebuild the parity part at its new place */
        int old_kb = kb;
        int new_kb = nb - mb;
        for (int r = 0; r < mb; r++) {
          for (int j = 0; j < mb; j++) {
            shift[r][new_kb + j] = shift[r][old_kb + j];
            shift[r][old_kb + j] = -1;
          }
        }
      }
      break;
    }

    case KS_TEST_OVERLAP:
      /* every information column in three consecutive layers, so neighbours share most columns */
      mb = 4;
      nb = 20;
      add_parity(shift, mb, nb, z, &rng);
      for (int c = 0; c < nb - mb; c++) {
        int rows[3] = {c % mb, (c + 1) % mb, (c + 2) % mb};
        random_shifts(shift, rows, 3, c, z, &rng);
      }
      order = 3;
      break;

    case KS_TEST_LARGEST:
      mb = 16;
      nb = 160;
      add_parity(shift, mb, nb, z, &rng);
      for (int c = 0; c < nb - mb; c++)
        spread_column(shift, c, c < 31 ? 5 : 4, mb, nb, z, 64, &rng);
      break;

    default: return -1;
  }

  for (int l = 0; l < mb; l++) layer_rows[l] = l;
  if ((kind & 0xFF) == KS_TEST_RANDOM) {
    for (int i = mb - 1; i > 0; i--) {
      int j = (int)ks_rng_below(&rng, (uint32_t)(i + 1));
      int t = layer_rows[i];
      layer_rows[i] = layer_rows[j];
      layer_rows[j] = t;
    }
  }
  int status = ks_code_from_matrix(code, z, mb, nb, shift, layer_rows, order, &rng);
  if (status == 0 && (kind & KS_TEST_ADVERSE)) status = adverse_order(code);
  return status;
}
