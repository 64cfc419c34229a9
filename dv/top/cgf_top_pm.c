/* Top testbench helper: line errors sorted into the code bits of their blocks, by received value */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FRAME_BYTES (CGF_FRAME_WORDS * CGF_WORD_BYTES)
#define ROW_LANES 255
#define INFO_LANES 239
#define LANE_BITS 128
#define PAR_LAG_ROWS 18
#define CODE_PAR_BITS 60270
#define BLOCK_FRAMES 8
#define MAX_BLOCKS 4096

typedef struct {
  long words;
  uint8_t sent[FRAME_BYTES];
  uint8_t received[FRAME_BYTES];
  long ones[MAX_BLOCKS];
  long zeros[MAX_BLOCKS];
  long outside;
} pm_errors;

static void vec_to_bytes(const svBitVecVal *vec, uint8_t *bytes) {
  int k;
  for (k = 0; k < CGF_WORD_BYTES; k++) bytes[k] = (uint8_t)(vec[15 - k / 4] >> (24 - 8 * (k % 4)));
}

void *cgf_top_pm_new(void) {
  pm_errors *pm = (pm_errors *)calloc(1, sizeof(*pm));
  if (!pm) abort();
  cgf_init();
  return pm;
}

void cgf_top_pm_free(void *handle) { free(handle); }

/* Block and received value of every differing bit of a frame, after descrambling */
static void sort_frame(pm_errors *pm, long frame) {
  int byte;
  cgf_scramble_frame(pm->sent);
  cgf_scramble_frame(pm->received);
  for (byte = 0; byte < FRAME_BYTES; byte++) {
    uint8_t diff = pm->sent[byte] ^ pm->received[byte];
    int bit;
    if (!diff) continue;
    for (bit = 0; bit < 8; bit++) {
      int row = byte / CGF_FROW_BYTES;
      int lane = (byte % CGF_FROW_BYTES) / CGF_LANE_BYTES;
      int lane_bit = ((byte % CGF_FROW_BYTES) % CGF_LANE_BYTES) * 8 + bit;
      int block_row = (int)(frame % BLOCK_FRAMES) * 4 + row;
      long block = frame / BLOCK_FRAMES;
      int value = (pm->received[byte] >> (7 - bit)) & 1;
      if (!((diff >> (7 - bit)) & 1)) continue;
      if (lane >= INFO_LANES) {
        long stream_row;
        long p;
        if (block_row >= PAR_LAG_ROWS) {
          stream_row = block_row - PAR_LAG_ROWS;
        } else {
          stream_row = block_row + 32 - PAR_LAG_ROWS;
          block--;
        }
        p = stream_row * 2048 + (long)(lane - INFO_LANES) * LANE_BITS + lane_bit;
        if (p >= CODE_PAR_BITS) block = -1;
      }
      if (block < 0 || block >= MAX_BLOCKS) {
        pm->outside++;
        continue;
      }
      if (value) pm->ones[block]++;
      else pm->zeros[block]++;
    }
  }
}

/* One line word as sent (before any error) and as received */
void cgf_top_pm_push(void *handle, const svBitVecVal *sent, const svBitVecVal *received) {
  pm_errors *pm = (pm_errors *)handle;
  long in_frame = pm->words % CGF_FRAME_WORDS;
  vec_to_bytes(sent, pm->sent + in_frame * CGF_WORD_BYTES);
  vec_to_bytes(received, pm->received + in_frame * CGF_WORD_BYTES);
  pm->words++;
  if (in_frame == CGF_FRAME_WORDS - 1) sort_frame(pm, pm->words / CGF_FRAME_WORDS - 1);
}

/* Errors on the code bits of a block, once the frames that carry its last parity are pushed */
int cgf_top_pm_block(void *handle, int block, int *ones, int *zeros) {
  pm_errors *pm = (pm_errors *)handle;
  if (block < 0 || block >= MAX_BLOCKS) return 0;
  if (pm->words < (long)(block + 2) * BLOCK_FRAMES * CGF_FRAME_WORDS) return 0;
  *ones = (int)pm->ones[block];
  *zeros = (int)pm->zeros[block];
  return 1;
}

#ifdef __cplusplus
}
#endif
