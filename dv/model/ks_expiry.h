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

/* ks_expiry_bound selectors, each a count of cycles from the issue of the transfer to the cycle
   in which its last beat is taken, except the two delays */
#define KS_EB_DELAY_MIN 0
#define KS_EB_DELAY_MAX 1
#define KS_EB_DELIVERED 2   /* a last beat up to here is delivered */
#define KS_EB_TIMED_OUT 3   /* a last beat after here has timed out */
#define KS_EB_NOT_COUNTED 4 /* a timed-out packet whose last beat is up to here is not dropped */
#define KS_EB_COUNTED 5     /* a timed-out packet whose last beat is after here is dropped once */

/* The rule of section "Timeouts" for a packet of the code in code_slot on a build of ports stream
   ports and slots soft-buffer slots. alone says that no other packet ended on its port in the 256
   cycles before its first beat, responses is the number of cycles with a response offered from 64
   cycles before the last beat until the end counts, and close_delay is the delay of the close that
   the rule calls s. Any response in that span gives r its bound 4 x slots + 2 x ports. -1 on a
   bad argument. */
int ks_expiry_bound(int code_slot, int timeout, int ports, int slots, int alone, int responses,
                    int close_delay, int which);

#ifdef __cplusplus
}
#endif

#endif
