#ifndef KS_EXPIRY_H
#define KS_EXPIRY_H

#ifdef __cplusplus
extern "C" {
#endif

/* a completion as the block reported it, compared field by field with a finished model job */
int ks_job_matches(int job, int status, int passes, int iterations, int excluded, int sweight_a,
                   int sweight_b, int flags, int zcount_a, int zcount_b);

/* Outcome of a one-pass job whose replica's packet end met the expiry of its transfer: the
   replica outcome (delivered or timeout) whose model completion equals the reported one, -1 when
   neither does and -2 when both do. */
int ks_expiry_outcome(int code_slot, int frame, int descriptor_iterations, int replica,
                      int other_outcome, int status, int passes, int iterations, int excluded,
                      int sweight_a, int sweight_b, int flags, int zcount_a, int zcount_b);

#ifdef __cplusplus
}
#endif

#endif
