/* Top testbench helpers on the reference model: raw receive words and line positions of errors */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"
#include "svdpi.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define FRAME_BYTES (CGF_FRAME_WORDS * CGF_WORD_BYTES)

/* Byte 0 of a 512-bit vector is its top byte */
static void vec_to_bytes(const svBitVecVal *vec, uint8_t *bytes) {
  int k;
  for (k = 0; k < CGF_WORD_BYTES; k++) bytes[k] = (uint8_t)(vec[15 - k / 4] >> (24 - 8 * (k % 4)));
}

static void bytes_to_vec(const uint8_t *bytes, svBitVecVal *vec) {
  int k;
  for (k = 0; k < 16; k++) vec[k] = 0;
  for (k = 0; k < CGF_WORD_BYTES; k++) vec[15 - k / 4] |= (svBitVecVal)bytes[k] << (24 - 8 * (k % 4));
}

/* Descrambled, uncorrected info words of aligned line words */

typedef struct {
  long words;
  uint8_t frame[FRAME_BYTES];
  uint8_t info[CGF_FRAME_INFO_WORDS][CGF_WORD_BYTES];
  int ready;
  int next;
} raw_rx;

void *cgf_top_raw_new(void) {
  raw_rx *raw = (raw_rx *)calloc(1, sizeof(*raw));
  if (!raw) abort();
  cgf_init();
  return raw;
}

void cgf_top_raw_free(void *handle) { free(handle); }

void cgf_top_raw_push(void *handle, const svBitVecVal *line) {
  raw_rx *raw = (raw_rx *)handle;
  long in_frame = raw->words % CGF_FRAME_WORDS;
  int s;
  int k;

  vec_to_bytes(line, raw->frame + in_frame * CGF_WORD_BYTES);
  raw->words++;
  if (in_frame != CGF_FRAME_WORDS - 1) return;

  cgf_scramble_frame(raw->frame);
  for (s = 0; s < CGF_FRAME_INFO_WORDS; s++)
    for (k = 0; k < 4; k++) {
      int lane = 4 * s + k;
      const uint8_t *src =
          raw->frame + (lane / CGF_INFO_LANES) * CGF_FROW_BYTES + (lane % CGF_INFO_LANES) * CGF_LANE_BYTES;
      memcpy(raw->info[s] + k * CGF_LANE_BYTES, src, CGF_LANE_BYTES);
    }
  raw->ready = CGF_FRAME_INFO_WORDS;
  raw->next = 0;
}

/* Words of a frame become available once its last line word is pushed */
int cgf_top_raw_pop(void *handle, svBitVecVal *data) {
  raw_rx *raw = (raw_rx *)handle;
  if (raw->next >= raw->ready) return 0;
  bytes_to_vec(raw->info[raw->next++], data);
  return 1;
}

/* Receive side of the regenerator model on the raw receive line, for the tests whose receive MFAS
   jumps. Its own transmit words are not needed, so they are dropped as they come. */

void *cgf_top_align_new(int reverting, int iterations) {
  cgf_regen *regen = cgf_regen_new(reverting, iterations);
  cgf_regen_client_on(regen);
  return regen;
}

void cgf_top_align_free(void *handle) { cgf_regen_free((cgf_regen *)handle); }

int cgf_top_align_push(void *handle, const svBitVecVal *line, int *in_frame, int *in_mf) {
  cgf_regen *regen = (cgf_regen *)handle;
  uint8_t word[CGF_WORD_BYTES];
  cgf_regen_align align;
  int sync;

  vec_to_bytes(line, word);
  sync = cgf_regen_push_raw(regen, word);
  while (cgf_regen_pop(regen, word)) {
  }
  cgf_regen_align_status(regen, &align);
  *in_frame = align.in_frame;
  *in_mf = align.in_mf;
  return sync;
}

int cgf_top_align_pop(void *handle, svBitVecVal *data, svBit *sof, svBit *uncorr, svBit *oof, svBit *nosync) {
  uint8_t word[CGF_WORD_BYTES];
  int flags;
  if (!cgf_regen_client_pop((cgf_regen *)handle, word, &flags)) return 0;
  bytes_to_vec(word, data);
  *sof = (svBit)(flags & 1);
  *uncorr = (svBit)(flags >> 1 & 1);
  *oof = (svBit)(flags >> 2 & 1);
  *nosync = (svBit)(flags >> 3 & 1);
  return 1;
}

/* The same words with their receive block, their index there, the line word of their first lane,
   counted from the first word pushed, and the bits the corrections changed */
int cgf_top_align_pop_word(void *handle, svBitVecVal *data, int *flags, int *index, int *block, long long *line,
                           int *fixed) {
  uint8_t word[CGF_WORD_BYTES];
  cgf_regen_client_word meta;
  if (!cgf_regen_client_pop_word((cgf_regen *)handle, word, &meta)) return 0;
  bytes_to_vec(word, data);
  *flags = meta.flags;
  *index = meta.index;
  *block = (int)meta.block;
  *line = meta.line;
  *fixed = meta.fixed;
  return 1;
}

/* What the receive side did with a block whose words are out, -1 before that */
int cgf_top_align_block(void *handle, int block, int *first_mfas, int *slot, int *decoded, int *uncorr, int *ones,
                        int *zeros) {
  cgf_regen_rx_info info;
  if (cgf_regen_rx_block_info((const cgf_regen *)handle, block, &info)) return -1;
  *first_mfas = info.first_mfas;
  *slot = info.slot;
  *decoded = info.decoded;
  *uncorr = info.uncorr;
  *ones = (int)info.ones;
  *zeros = (int)info.zeros;
  return 0;
}

/* Mode, previous mode, bypass and RS codeword counts of a started receive block, -1 before its start */
int cgf_top_align_rx_block(void *handle, int block, int *mode, int *prev_mode, int *bypass, int *rs_corrected,
                           int *rs_uncorr) {
  cgf_rx_block status;
  if (cgf_rx_block_status(cgf_regen_rx((cgf_regen *)handle), block, &status)) return -1;
  *mode = status.mode;
  *prev_mode = status.prev_mode;
  *bypass = status.bypass;
  *rs_corrected = status.rs_corrected;
  *rs_uncorr = status.rs_uncorr;
  return 0;
}

/* Bypass request for the next block start of the aligner */
void cgf_top_align_bypass(void *handle, int on) { cgf_regen_bypass((cgf_regen *)handle, on); }

/* Aligner state after the last word pushed, with that word's frame word and MFAS count */
void cgf_top_align_state(void *handle, int *in_frame, int *in_mf, int *shift, int *hits, int *frame_word,
                         int *mfas) {
  cgf_regen_align align;
  cgf_regen_align_status((const cgf_regen *)handle, &align);
  *in_frame = align.in_frame;
  *in_mf = align.in_mf;
  *shift = align.shift;
  *hits = (int)align.hits;
  *frame_word = align.frame_word;
  *mfas = align.mfas;
}

/* Line bit of array position (row, col), counted from the first bit of the block's first frame */
long long cgf_top_line_bit(int row, int col) {
  long n;
  cgf_init();
  if (row < 0 || row >= CGF_ROWS || col < 0 || col >= CGF_COLS) return -1;
  n = cgf_pos_code(row, col);
  return n < 0 ? -1 : cgf_code_line_bit(n);
}

/* Seeded error pattern of one block as line bits, kept until the next call */

static cgf_pattern block_pattern;

int cgf_top_block_errors(long long seed, int block, double ber) {
  cgf_init();
  cgf_pattern_block(&block_pattern, (uint64_t)seed, block, ber);
  return block_pattern.count;
}

long long cgf_top_block_error_bit(int index) {
  if (index < 0 || index >= block_pattern.count) return -1;
  return cgf_code_line_bit(cgf_pos_code(block_pattern.row[index], block_pattern.col[index]));
}

#ifdef __cplusplus
}
#endif
