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

/* RS view of one frame row: the model decoder's corrections and the injected errors */
typedef struct {
  int ready;
  int ones;
  int zeros;
  int fec_ones;
  int fec_zeros;
  int symbols;
  int corr_cws;
  int uncorr_cws;
  int exp_ones;
  int exp_zeros;
  int heavy_cws;
  int disagree_cws;
} rs_frow;

typedef struct {
  long words;
  uint8_t sent[FRAME_BYTES];
  uint8_t received[FRAME_BYTES];
  long ones[MAX_BLOCKS];
  long zeros[MAX_BLOCKS];
  long outside;
  long miscorrected;
  rs_frow *frows;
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

void cgf_top_pm_free(void *handle) {
  pm_errors *pm = (pm_errors *)handle;
  if (pm) free(pm->frows);
  free(pm);
}

/* Frame rows are decoded by the model only once this is called, because it costs time on long runs */
void cgf_top_pm_rs_on(void *handle) {
  pm_errors *pm = (pm_errors *)handle;
  if (pm->frows) return;
  pm->frows = (rs_frow *)calloc((size_t)MAX_BLOCKS * CGF_BLK_FROWS, sizeof(rs_frow));
  if (!pm->frows) abort();
}

/* One received frame row through the model's RS decoder, codeword by codeword. A codeword with up to
   eight byte errors must be corrected to exactly its injected errors, so its expectation is the
   injection. Above eight the decoder may fail or miscorrect, and the model's corrections stand in. */
static void rs_frame_row(pm_errors *pm, long frame, int row) {
  const uint8_t *sent = pm->sent + row * CGF_FROW_BYTES;
  const uint8_t *received = pm->received + row * CGF_FROW_BYTES;
  long index = frame * CGF_FRAME_ROWS + row;
  rs_frow *out;
  int way;

  if (index >= (long)MAX_BLOCKS * CGF_BLK_FROWS) return;
  out = &pm->frows[index];
  memset(out, 0, sizeof(*out));
  for (way = 0; way < CGF_RS_WAYS; way++) {
    uint8_t cw[CGF_RS_N];
    int byte_errors = 0;
    int inj[2] = {0, 0};
    int fixed[2] = {0, 0};
    int fixed_fec[2] = {0, 0};
    int count;
    int failed;
    int i;

    for (i = 0; i < CGF_RS_N; i++) {
      uint8_t diff = sent[way + CGF_RS_WAYS * i] ^ received[way + CGF_RS_WAYS * i];
      uint8_t rx = received[way + CGF_RS_WAYS * i];
      int bit;
      cw[i] = rx;
      if (!diff) continue;
      byte_errors++;
      for (bit = 0; bit < 8; bit++)
        if ((diff >> bit) & 1) inj[(rx >> bit) & 1]++;
    }
    if (!byte_errors) continue;

    failed = cgf_rs_decode(cw, &count) < 0;
    if (failed) {
      out->uncorr_cws++;
    } else if (count > 0) {
      out->corr_cws++;
      out->symbols += count;
      for (i = 0; i < CGF_RS_N; i++) {
        uint8_t flip = cw[i] ^ received[way + CGF_RS_WAYS * i];
        uint8_t rx = received[way + CGF_RS_WAYS * i];
        int bit;
        for (bit = 0; bit < 8; bit++) {
          if (!((flip >> bit) & 1)) continue;
          fixed[(rx >> bit) & 1]++;
          if (i >= CGF_RS_K) fixed_fec[(rx >> bit) & 1]++;
        }
      }
    }
    out->ones += fixed[1];
    out->zeros += fixed[0];
    out->fec_ones += fixed_fec[1];
    out->fec_zeros += fixed_fec[0];
    if (byte_errors > CGF_RS_T) {
      out->heavy_cws++;
      if (!failed && count > 0) pm->miscorrected++;
      out->exp_ones += fixed[1];
      out->exp_zeros += fixed[0];
    } else {
      out->exp_ones += inj[1];
      out->exp_zeros += inj[0];
      if (fixed[1] != inj[1] || fixed[0] != inj[0]) out->disagree_cws++;
    }
  }
  out->ready = 1;
}

/* Block and received value of every differing bit of a frame, after descrambling */
static void sort_frame(pm_errors *pm, long frame) {
  int byte;
  int row;
  cgf_scramble_frame(pm->sent);
  cgf_scramble_frame(pm->received);
  if (pm->frows)
    for (row = 0; row < CGF_FRAME_ROWS; row++) rs_frame_row(pm, frame, row);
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

/* Codewords above eight byte errors that the model decoded to another codeword */
int cgf_top_pm_miscorrected(void *handle) { return (int)((pm_errors *)handle)->miscorrected; }

/* RS view of frame row frow (counted from the first frame pushed), once its frame is pushed */
int cgf_top_pm_frow(void *handle, int frow, int *ones, int *zeros, int *fec_ones, int *fec_zeros, int *symbols,
                    int *corr_cws, int *uncorr_cws, int *exp_ones, int *exp_zeros, int *heavy_cws,
                    int *disagree_cws) {
  pm_errors *pm = (pm_errors *)handle;
  const rs_frow *row;
  if (!pm->frows || frow < 0 || frow >= MAX_BLOCKS * CGF_BLK_FROWS) return 0;
  row = &pm->frows[frow];
  if (!row->ready) return 0;
  *ones = row->ones;
  *zeros = row->zeros;
  *fec_ones = row->fec_ones;
  *fec_zeros = row->fec_zeros;
  *symbols = row->symbols;
  *corr_cws = row->corr_cws;
  *uncorr_cws = row->uncorr_cws;
  *exp_ones = row->exp_ones;
  *exp_zeros = row->exp_zeros;
  *heavy_cws = row->heavy_cws;
  *disagree_cws = row->disagree_cws;
  return 1;
}

#ifdef __cplusplus
}
#endif
