#include "ks_expiry.h"
#include "ks_internal.h"

int ks_job_matches(int job, int status, int passes, int iterations, int excluded, int sweight_a,
                   int sweight_b, int flags, int zcount_a, int zcount_b) {
  if (ks_job_field(job, KS_JF_DONE) != 1) return 0;
  return ks_job_field(job, KS_JF_STATUS) == status && ks_job_field(job, KS_JF_PASSES) == passes &&
         ks_job_field(job, KS_JF_ITERATIONS) == iterations &&
         ks_job_field(job, KS_JF_EXCLUDED) == excluded &&
         ks_job_field(job, KS_JF_SYNDROME_A) == sweight_a &&
         ks_job_field(job, KS_JF_SYNDROME_B) == sweight_b &&
         ks_job_field(job, KS_JF_FLAGS) == (flags & ~KS_FL_CALIBRATED) &&
         ks_job_field(job, KS_JF_ZERO_A) == zcount_a && ks_job_field(job, KS_JF_ZERO_B) == zcount_b;
}

int ks_expiry_outcome(int code_slot, int frame, int descriptor_iterations, int replica,
                      int other_outcome, int status, int passes, int iterations, int excluded,
                      int sweight_a, int sweight_b, int flags, int zcount_a, int zcount_b) {
  static const int candidates[2] = {KS_OUT_DELIVERED, KS_OUT_TIMEOUT};
  int matched[2] = {0, 0};
  if (replica < 0 || replica > 1) return -1;

  for (int i = 0; i < 2; i++) {
    int outcome[2];
    int job = ks_job_new(code_slot, frame, 1, descriptor_iterations);
    if (job < 0) return -1;
    outcome[replica] = candidates[i];
    outcome[1 - replica] = other_outcome;
    if (ks_job_pass(job, outcome[0], outcome[1]) == 1)
      matched[i] = ks_job_matches(job, status, passes, iterations, excluded, sweight_a, sweight_b, flags,
                                  zcount_a, zcount_b);
    ks_job_free(job);
  }

  if (matched[0] && matched[1]) return -2;
  if (matched[0]) return KS_OUT_DELIVERED;
  if (matched[1]) return KS_OUT_TIMEOUT;
  return -1;
}

static int column_degree(const ks_code_t *code, int column) {
  return code->column_start[column + 1] - code->column_start[column];
}

/* bound of q, the syndrome count's cycles to the packet's end beyond c + 3 */
static int count_delay(const ks_code_t *code, int alone) {
  int light = code->z == 256 ? 8 : 4;
  int full_rate = code->z == 256 ? 12 : 6;
  int heaviest = 0;
  int largest = 0;
  int earlier = 0;
  for (int c = 0; c < code->nb; c++)
    if (column_degree(code, c) > heaviest) heaviest = column_degree(code, c);
  if (alone && heaviest <= light) return 0;
  if (alone && heaviest <= full_rate) return 4;

  /* Columns before the packet's first come from an earlier packet of any code, which has at
     least three columns, so one in three of them can end a packet. */
  for (int k = 1; k <= 5; k++) {
    int c = code->nb - 1 - k;
    if (c < 0) {
      earlier++;
      largest = KS_MAX_MB;
    } else if (column_degree(code, c) > largest) {
      largest = column_degree(code, c);
    }
  }
  return 5 * largest + 14 * ((earlier + 2) / 3);
}

int ks_expiry_bound(int code_slot, int timeout, int ports, int slots, int alone, int responses,
                    int close_delay, int which) {
  const ks_code_t *code;
  int last_column;
  int delay;
  int word_delay;
  int response_delay;
  int latest_expiry = 5 * timeout / 4;
  if (code_slot < 0 || code_slot >= KS_CODE_SLOTS || timeout < 64 || ports < 1 || slots < 1 ||
      responses < 0 || close_delay < 0)
    return -1;
  code = ks_code_get(code_slot);
  if (!code->valid) return -1;
  last_column = column_degree(code, code->nb - 1);
  delay = count_delay(code, alone);
  word_delay = alone && delay <= 4 ? 0 : delay + 16;
  response_delay = responses > 0 ? 4 * slots + 2 * ports : 0;

  switch (which) {
    case KS_EB_DELAY_MIN: return 19 + last_column;
    case KS_EB_DELAY_MAX: return 19 + last_column + delay + ports - 1 + response_delay;
    case KS_EB_DELIVERED: return timeout - (19 + last_column + delay + ports - 1 + response_delay);
    case KS_EB_TIMED_OUT: return latest_expiry + 4 - (19 + last_column);
    case KS_EB_NOT_COUNTED: return timeout + 7 - (ports - 1) - word_delay;
    case KS_EB_COUNTED: return latest_expiry + 10 + close_delay;
    default: return -1;
  }
}
