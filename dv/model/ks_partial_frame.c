#include <stdlib.h>

#include "ks_frame.h"

#ifdef __cplusplus
extern "C" {
#endif
int ks_frame_partial_syndrome_weight(int handle, int replica, int columns);
#ifdef __cplusplus
}
#endif

/* syndrome weight of a packet that ended after its first `columns` columns, the others taken as zero */
int ks_frame_partial_syndrome_weight(int handle, int replica, int columns) {
  ks_frame_t *frame = ks_frame_get(handle);
  if (!frame || replica < 0 || replica > 1 || columns < 0 || columns > frame->nb) return -1;
  uint8_t *hard = (uint8_t *)calloc((size_t)frame->n, 1);
  if (!hard) return -1;
  for (int bit = 0; bit < columns * frame->z; bit++)
    hard[bit] = frame->plane[replica][KS_PLANE_HARD][bit] ^ frame->key[replica][bit];
  int weight = ks_code_syndrome_weight(ks_code_get(frame->code_slot), hard);
  free(hard);
  return weight;
}
