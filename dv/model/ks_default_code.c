#include <string.h>

#include "ks_internal.h"

#define DEFAULT_Z 256
#define DEFAULT_MB 16
#define DEFAULT_NB 144
#define DEFAULT_SEED 0x4B530001u
#define MIDDLE_ROW 14
#define MIN_SPACING 3

static int distance(int a, int b, int mb) {
  int d = ((a - b) % mb + mb) % mb;
  return d < mb - d ? d : mb - d;
}

/*
 * Rows of each information column, spaced at least MIN_SPACING layers apart in cyclic layer
 * order. Each column starts on a random legal set of layers, and a local search then moves
 * columns between legal sets until every layer holds its demand.
 */
static int spaced(unsigned mask) {
  for (int p = 0; p < DEFAULT_MB; p++) {
    if (!((mask >> p) & 1)) continue;
    for (int q = p + 1; q < DEFAULT_MB; q++)
      if (((mask >> q) & 1) && distance(p, q, DEFAULT_MB) < MIN_SPACING) return 0;
  }
  return 1;
}

static int place_columns(const int demand[DEFAULT_MB], const int degree[], int kb, ks_rng_t *rng,
                         int rows_of[][5]) {
  static unsigned candidates[6][4096];
  static int candidate_count[6];
  unsigned chosen[DEFAULT_NB];
  int load[DEFAULT_MB];

  memset(candidate_count, 0, sizeof(candidate_count));
  for (unsigned mask = 1; mask < (1u << DEFAULT_MB); mask++) {
    int d = __builtin_popcount(mask);
    if (d >= 4 && d <= 5 && spaced(mask)) candidates[d][candidate_count[d]++] = mask;
  }

  memset(load, 0, sizeof(load));
  for (int c = 0; c < kb; c++) {
    int d = degree[c];
    chosen[c] = candidates[d][ks_rng_below(rng, (uint32_t)candidate_count[d])];
    for (int p = 0; p < DEFAULT_MB; p++) load[p] += (chosen[c] >> p) & 1;
  }

  for (int sweep = 0; sweep < 2000; sweep++) {
    int cost = 0;
    for (int p = 0; p < DEFAULT_MB; p++) cost += (load[p] - demand[p]) * (load[p] - demand[p]);
    if (cost == 0) break;
    int c = (int)ks_rng_below(rng, (uint32_t)kb);
    int d = degree[c];
    for (int p = 0; p < DEFAULT_MB; p++) load[p] -= (chosen[c] >> p) & 1;
    int best_cost = -1;
    int ties = 0;
    for (int i = 0; i < candidate_count[d]; i++) {
      unsigned mask = candidates[d][i];
      int trial = 0;
      for (int p = 0; p < DEFAULT_MB; p++) {
        int excess = load[p] + (int)((mask >> p) & 1) - demand[p];
        trial += excess * excess;
      }
      if (best_cost < 0 || trial < best_cost) {
        best_cost = trial;
        chosen[c] = mask;
        ties = 1;
      } else if (trial == best_cost && ks_rng_below(rng, (uint32_t)++ties) == 0) {
        chosen[c] = mask;
      }
    }
    for (int p = 0; p < DEFAULT_MB; p++) load[p] += (chosen[c] >> p) & 1;
  }

  for (int p = 0; p < DEFAULT_MB; p++)
    if (load[p] != demand[p]) return -1;
  for (int c = 0; c < kb; c++) {
    int k = 0;
    for (int p = 0; p < DEFAULT_MB; p++)
      if ((chosen[c] >> p) & 1) rows_of[c][k++] = p;
  }
  return 0;
}

/* shift for entry (r, c) that closes no 4-cycle and as few 6-cycles as possible */
static int choose_shift(int shift[KS_MAX_MB][KS_MAX_NB], int r, int c, ks_rng_t *rng) {
  static int four[DEFAULT_Z];
  static int six[DEFAULT_Z];
  const int z = DEFAULT_Z;
  memset(four, 0, sizeof(four));
  memset(six, 0, sizeof(six));

  for (int r2 = 0; r2 < DEFAULT_MB; r2++) {
    if (r2 == r || shift[r2][c] < 0) continue;
    for (int c2 = 0; c2 < DEFAULT_NB; c2++) {
      if (c2 == c || shift[r2][c2] < 0) continue;
      int partial = shift[r2][c] - shift[r2][c2];
      if (shift[r][c2] >= 0) four[((partial + shift[r][c2]) % z + z) % z]++;
      for (int r3 = 0; r3 < DEFAULT_MB; r3++) {
        if (r3 == r || r3 == r2 || shift[r3][c2] < 0) continue;
        for (int c3 = 0; c3 < DEFAULT_NB; c3++) {
          if (c3 == c || c3 == c2 || shift[r3][c3] < 0 || shift[r][c3] < 0) continue;
          int s = partial + shift[r3][c2] - shift[r3][c3] + shift[r][c3];
          six[(s % z + z) % z]++;
        }
      }
    }
  }

  int best = -1;
  int best_cost = 0;
  int ties = 0;
  for (int s = 0; s < z; s++) {
    if (four[s]) continue;
    if (best < 0 || six[s] < best_cost) {
      best = s;
      best_cost = six[s];
      ties = 1;
    } else if (six[s] == best_cost && ks_rng_below(rng, (uint32_t)++ties) == 0) {
      best = s;
    }
  }
  return best;
}

int ks_code_build_default(ks_code_t *code) {
  const int mb = DEFAULT_MB;
  const int kb = DEFAULT_NB - DEFAULT_MB;
  int layer_rows[DEFAULT_MB];
  int shift[KS_MAX_MB][KS_MAX_NB];
  int degree[DEFAULT_NB];
  int rows_of[DEFAULT_NB][5];
  ks_rng_t rng;

  /* layer l reads row 3l mod 16, so rows r and r + 1 are five layers apart */
  for (int l = 0; l < mb; l++) layer_rows[l] = (3 * l) % mb;

  for (int r = 0; r < KS_MAX_MB; r++)
    for (int c = 0; c < KS_MAX_NB; c++) shift[r][c] = -1;

  /* dual-diagonal parity, weight-3 column with shifts 1, 0, 1 */
  shift[0][kb] = 1;
  shift[MIDDLE_ROW][kb] = 0;
  shift[mb - 1][kb] = 1;
  for (int j = 1; j < mb; j++) {
    shift[j - 1][kb + j] = 0;
    shift[j][kb + j] = 0;
  }

  /* 543 information entries, 34 a row (33 in the middle row), 31 columns of degree 5 */
  int placed = -1;
  for (int attempt = 0; attempt < 100 && placed < 0; attempt++) {
    int demand[DEFAULT_MB];
    ks_rng_seed(&rng, (uint64_t)DEFAULT_SEED + (uint64_t)attempt * 0x100000001ull);
    for (int p = 0; p < mb; p++) demand[p] = layer_rows[p] == MIDDLE_ROW ? 33 : 34;
    for (int c = 0; c < kb; c++) degree[c] = (c % 4 == 1 && c < 124) ? 5 : 4;
    placed = place_columns(demand, degree, kb, &rng, rows_of);
  }
  if (placed < 0) return -2;

  for (int c = 0; c < kb; c++) {
    for (int k = 0; k < degree[c]; k++) {
      int r = layer_rows[rows_of[c][k]];
      int s = choose_shift(shift, r, c, &rng);
      if (s < 0) return -3;
      shift[r][c] = s;
    }
  }
  return ks_code_from_matrix(code, DEFAULT_Z, mb, DEFAULT_NB, shift, layer_rows, 2, &rng);
}

int ks_code_load_default(int slot) {
  ks_code_t *code = ks_code_get(slot);
  if (!code) return -1;
  static ks_code_t cached;
  static int ready = 0;
  if (!ready) {
    if (ks_code_build_default(&cached) != 0) return -1;
    ready = 1;
  }
  memcpy(code, &cached, sizeof(*code));
  return 0;
}
