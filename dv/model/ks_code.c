#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ks_internal.h"

ks_code_t ks_codes[KS_CODE_SLOTS];

ks_code_t *ks_code_get(int slot) {
  if (slot < 0 || slot >= KS_CODE_SLOTS) return NULL;
  return &ks_codes[slot];
}

int ks_code_clear(int slot) {
  ks_code_t *code = ks_code_get(slot);
  if (!code) return -1;
  memset(code, 0, sizeof(*code));
  return 0;
}

int ks_code_image_set(int slot, int address, unsigned int value) {
  ks_code_t *code = ks_code_get(slot);
  if (!code || address < 0 || address >= KS_IMAGE_WORDS) return -1;
  code->image[address] = value;
  code->valid = 0;
  return 0;
}

unsigned int ks_code_image_word(int slot, int address) {
  ks_code_t *code = ks_code_get(slot);
  if (!code || address < 0 || address >= KS_IMAGE_WORDS) return 0;
  return code->image[address];
}

/* image checks and derived tables */

static int detect_dual_diagonal(ks_code_t *code) {
  int mb = code->mb;
  int kb = code->nb - mb;
  int odd[KS_MAX_Z] = {0};

  for (int j = 1; j < mb; j++) {
    for (int r = 0; r < mb; r++) {
      int want = (r == j - 1 || r == j) ? 0 : -1;
      if (code->shift_of[r][kb + j] != want) return 0;
    }
  }
  code->weight3_rows = 0;
  for (int r = 0; r < mb; r++) {
    int s = code->shift_of[r][kb];
    if (s >= 0) {
      odd[s] ^= 1;
      code->weight3_rows++;
    }
  }
  int found = -1;
  for (int s = 0; s < code->z; s++) {
    if (!odd[s]) continue;
    if (found >= 0) return 0;
    found = s;
  }
  if (found < 0) return 0;
  code->parity_shift = found;
  return 1;
}

/* the lowest-numbered failing check is reported */
static void fail(int *result, int code) {
  if (*result == 0 || code < *result) *result = code;
}

int ks_code_parse(ks_code_t *code) {
  int result = KS_COMMIT_OK;
  uint32_t w0 = code->image[KS_IMG_PARAM];

  code->valid = 0;
  code->encodable = 0;
  code->z = (w0 & 1) ? 256 : 128;
  code->mb = (int)((w0 >> 8) & 0x1F);
  code->nb = (int)((w0 >> 16) & 0xFF);
  code->count = (int)(code->image[KS_IMG_COUNT] & 0x3FF);
  if (code->mb < 2 || code->mb > KS_MAX_MB) return KS_COMMIT_MB;
  if (code->nb > KS_MAX_NB || code->nb <= code->mb) return KS_COMMIT_NB;
  if (code->count < 1 || code->count > KS_MAX_E) return KS_COMMIT_COUNT;

  for (int r = 0; r < KS_MAX_MB; r++)
    for (int c = 0; c < KS_MAX_NB; c++) code->shift_of[r][c] = -1;

  /* column view */
  int column = 0;
  int degree = 0;
  code->column_start[0] = 0;
  for (int i = 0; i < code->count; i++) {
    uint32_t word = code->image[KS_IMG_COLUMN_VIEW + i];
    int shift = (int)(word & 0xFF);
    int row = (int)((word >> 8) & 0xF);
    if (shift >= code->z) fail(&result, KS_COMMIT_SHIFT);
    if (row >= code->mb) fail(&result, KS_COMMIT_INDEX);
    if (column >= code->nb) fail(&result, KS_COMMIT_COLUMN);
    code->view_row[i] = (uint8_t)row;
    code->view_shift[i] = (uint16_t)shift;
    if (column < code->nb && row < code->mb) code->shift_of[row][column] = shift;
    degree++;
    if ((word >> 15) & 1) {
      if (degree > KS_MAX_MB) fail(&result, KS_COMMIT_COLUMN);
      column++;
      if (column <= code->nb) code->column_start[column] = i + 1;
      degree = 0;
    }
  }
  if (column != code->nb || degree != 0) fail(&result, KS_COMMIT_COLUMN);

  /* schedule, each layer's row taken from its first entry */
  int layer = 0;
  int rows_seen = 0;
  degree = 0;
  code->layer_start[0] = 0;
  for (int i = 0; i < code->count; i++) {
    uint32_t word = code->image[KS_IMG_SCHEDULE + i];
    int shift = (int)(word & 0xFF);
    int col = (int)((word >> 8) & 0xFF);
    int row = (int)((word >> 16) & 0xF);
    if (shift >= code->z) fail(&result, KS_COMMIT_SHIFT);
    if (row >= code->mb || col >= code->nb) fail(&result, KS_COMMIT_INDEX);
    if (layer >= code->mb) fail(&result, KS_COMMIT_LAYER);
    if (degree == 0 && layer < code->mb) {
      if (rows_seen & (1 << row)) fail(&result, KS_COMMIT_LAYER);
      rows_seen |= 1 << row;
      code->layer_row[layer] = row;
    }
    code->sched_column[i] = (uint8_t)col;
    code->sched_shift[i] = (uint16_t)shift;
    degree++;
    if ((word >> 23) & 1) {
      if (degree < 2 || degree > 64) fail(&result, KS_COMMIT_LAYER);
      layer++;
      if (layer <= code->mb) code->layer_start[layer] = i + 1;
      degree = 0;
    }
  }
  if (layer != code->mb || degree != 0) fail(&result, KS_COMMIT_LAYER);
  if (result) return result;

  code->encodable = ks_code_views_agree_of(code) && detect_dual_diagonal(code);
  code->valid = 1;
  return KS_COMMIT_OK;
}

/* both views hold the same set of circulants, rows ascending within each column */
int ks_code_views_agree_of(const ks_code_t *code) {
  int entries = 0;
  for (int c = 0; c < code->nb; c++) {
    int previous = -1;
    for (int i = code->column_start[c]; i < code->column_start[c + 1]; i++) {
      if (code->view_row[i] <= previous) return 0;
      previous = code->view_row[i];
    }
  }
  for (int l = 0; l < code->mb; l++) {
    int row = code->layer_row[l];
    for (int i = code->layer_start[l]; i < code->layer_start[l + 1]; i++) {
      uint32_t word = code->image[KS_IMG_SCHEDULE + i];
      int col = code->sched_column[i];
      if ((int)((word >> 16) & 0xF) != row) return 0;
      if (code->shift_of[row][col] != code->sched_shift[i]) return 0;
      for (int j = code->layer_start[l]; j < i; j++)
        if (code->sched_column[j] == col) return 0;
      entries++;
    }
  }
  return entries == code->count;
}

int ks_code_views_agree(int slot) {
  ks_code_t *code = ks_code_get(slot);
  if (!code || !code->valid) return -1;
  return ks_code_views_agree_of(code);
}

int ks_code_commit(int slot) {
  ks_code_t *code = ks_code_get(slot);
  if (!code) return -1;
  return ks_code_parse(code);
}

int ks_code_param(int slot, int which) {
  ks_code_t *code = ks_code_get(slot);
  if (!code) return -1;
  int kb = code->nb - code->mb;
  int max_degree = 0;
  switch (which) {
    case KS_P_VALID: return code->valid;
    case KS_P_Z: return code->z;
    case KS_P_MB: return code->mb;
    case KS_P_NB: return code->nb;
    case KS_P_E: return code->count;
    case KS_P_N: return code->nb * code->z;
    case KS_P_K: return kb * code->z;
    case KS_P_DATA_BYTES: return kb * code->z / 8;
    case KS_P_ENCODABLE: return code->encodable;
    case KS_P_MAX_ROW_DEGREE:
      for (int l = 0; l < code->mb; l++) {
        int d = code->layer_start[l + 1] - code->layer_start[l];
        if (d > max_degree) max_degree = d;
      }
      return max_degree;
    case KS_P_MAX_COL_DEGREE:
      for (int c = 0; c < code->nb; c++) {
        int d = code->column_start[c + 1] - code->column_start[c];
        if (d > max_degree) max_degree = d;
      }
      return max_degree;
    default: return -1;
  }
}

/* image files */

int ks_code_load_file(int slot, const char *path) {
  ks_code_t *code = ks_code_get(slot);
  if (!code || !path) return -1;
  FILE *file = fopen(path, "r");
  if (!file) return KS_COMMIT_FILE;
  memset(code, 0, sizeof(*code));
  char line[256];
  while (fgets(line, sizeof(line), file)) {
    char *text = line;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == '#' || *text == '\n' || *text == '\r' || *text == 0) continue;
    unsigned int address;
    unsigned int value;
    if (sscanf(text, "%x %x", &address, &value) != 2 || address >= KS_IMAGE_WORDS) {
      fclose(file);
      return KS_COMMIT_FILE;
    }
    code->image[address] = value;
  }
  fclose(file);
  return ks_code_parse(code);
}

int ks_code_write_file(int slot, const char *path, const char *first_line) {
  ks_code_t *code = ks_code_get(slot);
  if (!code || !code->valid || !path) return -1;
  FILE *file = fopen(path, "w");
  if (!file) return -1;
  if (first_line) fprintf(file, "# %s\n", first_line);
  fprintf(file, "%03x %08x\n", KS_IMG_PARAM, code->image[KS_IMG_PARAM]);
  fprintf(file, "%03x %08x\n", KS_IMG_COUNT, code->image[KS_IMG_COUNT]);
  for (int i = 0; i < code->count; i++)
    fprintf(file, "%03x %08x\n", KS_IMG_COLUMN_VIEW + i, code->image[KS_IMG_COLUMN_VIEW + i]);
  for (int i = 0; i < code->count; i++)
    fprintf(file, "%03x %08x\n", KS_IMG_SCHEDULE + i, code->image[KS_IMG_SCHEDULE + i]);
  fclose(file);
  return 0;
}

/* building an image from a base matrix */

static int cyclic_distance_forward(int from, int to, int mb) { return ((to - from) % mb + mb - 1) % mb + 1; }

int ks_code_from_matrix(ks_code_t *code, int z, int mb, int nb, int shift[KS_MAX_MB][KS_MAX_NB],
                        const int *layer_rows, int order_columns, ks_rng_t *rng) {
  int position[KS_MAX_MB];
  int count = 0;

  memset(code, 0, sizeof(*code));
  code->image[KS_IMG_PARAM] = (z == 256 ? 1u : 0u) | ((uint32_t)mb << 8) | ((uint32_t)nb << 16);
  for (int l = 0; l < mb; l++) position[layer_rows[l]] = l;

  /* column view */
  for (int c = 0; c < nb; c++) {
    int last_row = -1;
    for (int r = 0; r < mb; r++)
      if (shift[r][c] >= 0) last_row = r;
    for (int r = 0; r < mb; r++) {
      if (shift[r][c] < 0) continue;
      if (count >= KS_MAX_E) return -1;
      code->image[KS_IMG_COLUMN_VIEW + count] =
          (uint32_t)shift[r][c] | ((uint32_t)r << 8) | (r == last_row ? 0x8000u : 0u);
      count++;
    }
  }
  code->image[KS_IMG_COUNT] = (uint32_t)count;

  /* schedule */
  int index = 0;
  for (int l = 0; l < mb; l++) {
    int row = layer_rows[l];
    int columns[KS_MAX_NB];
    int keys[KS_MAX_NB];
    int degree = 0;
    for (int c = 0; c < nb; c++) {
      if (shift[row][c] < 0) continue;
      int ahead = mb;
      int behind = mb;
      for (int r = 0; r < mb; r++) {
        if (r == row || shift[r][c] < 0) continue;
        int forward = cyclic_distance_forward(l, position[r], mb);
        int backward = cyclic_distance_forward(position[r], l, mb);
        if (forward < ahead) ahead = forward;
        if (backward < behind) behind = backward;
      }
      columns[degree] = c;
      keys[degree] = ahead - behind;
      degree++;
    }

    if (order_columns == 1) {
      for (int i = degree - 1; i > 0; i--) {
        int j = (int)ks_rng_below(rng, (uint32_t)(i + 1));
        int t = columns[i];
        columns[i] = columns[j];
        columns[j] = t;
      }
    } else if (order_columns == 2 || order_columns == 3) {
      /* 2: shared with the next layer early, shared with the previous one late; 3: the reverse */
      int sign = order_columns == 2 ? 1 : -1;
      for (int i = 1; i < degree; i++) {
        for (int j = i; j > 0 && sign * keys[j] < sign * keys[j - 1]; j--) {
          int t = keys[j];
          keys[j] = keys[j - 1];
          keys[j - 1] = t;
          t = columns[j];
          columns[j] = columns[j - 1];
          columns[j - 1] = t;
        }
      }
    }

    for (int i = 0; i < degree; i++) {
      int c = columns[i];
      code->image[KS_IMG_SCHEDULE + index] = (uint32_t)shift[row][c] | ((uint32_t)c << 8) |
                                             ((uint32_t)row << 16) |
                                             (i == degree - 1 ? 0x800000u : 0u);
      index++;
    }
  }
  return ks_code_parse(code);
}

/* syndrome and encoder */

int ks_code_syndrome_weight(const ks_code_t *code, const uint8_t *bits) {
  int z = code->z;
  int weight = 0;
  for (int r = 0; r < code->mb; r++) {
    uint8_t check[KS_MAX_Z];
    memset(check, 0, sizeof(check));
    for (int c = 0; c < code->nb; c++) {
      int s = code->shift_of[r][c];
      if (s < 0) continue;
      const uint8_t *column = bits + c * z;
      for (int i = 0; i < z; i++) check[i] ^= column[(i + s) & (z - 1)];
    }
    for (int i = 0; i < z; i++) weight += check[i];
  }
  return weight;
}

static void add_rotated(uint8_t *target, const uint8_t *column, int s, int z) {
  for (int i = 0; i < z; i++) target[i] ^= column[(i + s) & (z - 1)];
}

int ks_code_encode(const ks_code_t *code, uint8_t *bits) {
  if (!code->valid || !code->encodable) return -1;
  int z = code->z;
  int mb = code->mb;
  int kb = code->nb - mb;
  uint8_t lambda[KS_MAX_MB][KS_MAX_Z];
  uint8_t sum[KS_MAX_Z];

  memset(lambda, 0, sizeof(lambda));
  memset(sum, 0, sizeof(sum));
  for (int r = 0; r < mb; r++) {
    for (int c = 0; c < kb; c++) {
      int s = code->shift_of[r][c];
      if (s >= 0) add_rotated(lambda[r], bits + c * z, s, z);
    }
    for (int i = 0; i < z; i++) sum[i] ^= lambda[r][i];
  }

  /* p0 from the sum of all rows, then the dual diagonal row by row */
  uint8_t *p0 = bits + kb * z;
  for (int j = 0; j < z; j++) p0[j] = sum[(j - code->parity_shift + z) & (z - 1)];
  for (int r = 0; r + 1 < mb; r++) {
    uint8_t *next = bits + (kb + r + 1) * z;
    for (int i = 0; i < z; i++) next[i] = lambda[r][i];
    if (r > 0) {
      const uint8_t *current = bits + (kb + r) * z;
      for (int i = 0; i < z; i++) next[i] ^= current[i];
    }
    int s = code->shift_of[r][kb];
    if (s >= 0) add_rotated(next, p0, s, z);
  }
  return 0;
}

/* 4-cycles: rows r1 < r2 sharing columns c1 < c2 with equal shift sums */

int ks_code_four_cycles(int slot) {
  ks_code_t *code = ks_code_get(slot);
  if (!code || !code->valid) return -1;
  int cycles = 0;
  for (int r1 = 0; r1 < code->mb; r1++) {
    for (int r2 = r1 + 1; r2 < code->mb; r2++) {
      for (int c1 = 0; c1 < code->nb; c1++) {
        if (code->shift_of[r1][c1] < 0 || code->shift_of[r2][c1] < 0) continue;
        for (int c2 = c1 + 1; c2 < code->nb; c2++) {
          if (code->shift_of[r1][c2] < 0 || code->shift_of[r2][c2] < 0) continue;
          int d = code->shift_of[r1][c1] - code->shift_of[r1][c2] + code->shift_of[r2][c2] -
                  code->shift_of[r2][c1];
          if (((d % code->z) + code->z) % code->z == 0) cycles++;
        }
      }
    }
  }
  return cycles;
}
