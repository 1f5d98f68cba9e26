#include "ks_expiry.h"
#include "ks_model.h"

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
