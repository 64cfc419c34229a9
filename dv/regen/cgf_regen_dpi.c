/* DPI wrappers of the model's regenerator path */
#include "cgf_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static void vec_to_bytes(const svBitVecVal *vec, uint8_t *bytes) {
  int k;
  for (k = 0; k < CGF_WORD_BYTES; k++) bytes[k] = (uint8_t)(vec[15 - k / 4] >> (24 - 8 * (k % 4)));
}

static void bytes_to_vec(const uint8_t *bytes, svBitVecVal *vec) {
  int k;
  for (k = 0; k < 16; k++) vec[k] = 0;
  for (k = 0; k < CGF_WORD_BYTES; k++) vec[15 - k / 4] |= (svBitVecVal)bytes[k] << (24 - 8 * (k % 4));
}

void *cgf_regen_dpi_new(int reverting, int iterations, int follow, int lof_frames) {
  cgf_regen *regen = cgf_regen_new(reverting, iterations);
  cgf_regen_follow(regen, follow);
  cgf_regen_lof_frames(regen, lof_frames);
  return regen;
}

void cgf_regen_dpi_free(void *regen) { cgf_regen_free((cgf_regen *)regen); }

int cgf_regen_dpi_push(void *regen, const svBitVecVal *line) {
  uint8_t word[CGF_WORD_BYTES];
  vec_to_bytes(line, word);
  return cgf_regen_push_raw((cgf_regen *)regen, word);
}

int cgf_regen_dpi_pop(void *regen, svBitVecVal *line, int *block) {
  uint8_t word[CGF_WORD_BYTES];
  long serial;
  if (!cgf_regen_pop_block((cgf_regen *)regen, word, &serial)) return 0;
  bytes_to_vec(word, line);
  *block = (int)serial;
  return 1;
}

int cgf_regen_dpi_lof(void *regen) {
  cgf_regen_align align;
  cgf_regen_align_status((const cgf_regen *)regen, &align);
  return align.lof_seen;
}

void cgf_regen_dpi_bypass(void *regen, int on) { cgf_regen_bypass((cgf_regen *)regen, on); }

/* What the receive side did with a block whose words are out of the receive model, -1 before that */
int cgf_regen_dpi_rx_block(void *regen, int block, int *first_mfas, int *slot, int *mode, int *bypass,
                           int *rs_corrected, int *corrected_words) {
  cgf_regen_rx_info info;
  if (cgf_regen_rx_block_info((const cgf_regen *)regen, block, &info)) return -1;
  *first_mfas = info.first_mfas;
  *slot = info.slot;
  *mode = info.mode;
  *bypass = info.bypass;
  *rs_corrected = info.rs_corrected;
  *corrected_words = (int)info.corrected_words;
  return 0;
}

void cgf_regen_dpi_hold(void *regen, int tx_mode, int rx_mode, int rx_prev_mode) {
  cgf_regen_hold((cgf_regen *)regen, tx_mode, rx_mode, rx_prev_mode);
}

void cgf_regen_dpi_rx_modes(void *regen, int *mode, int *prev_mode) {
  cgf_regen_rx_modes((const cgf_regen *)regen, mode, prev_mode);
}

int cgf_regen_dpi_request(void *regen, int block, int mode, int lead) {
  return cgf_regen_tx_request((cgf_regen *)regen, block, mode, lead);
}

int cgf_regen_dpi_block(void *regen, int block, int *decoded, int *ais_words, int *tx_mode, int *rx_mode,
                        int *first_mfas, int *between) {
  cgf_regen_block status;
  if (cgf_regen_block_status((cgf_regen *)regen, block, &status)) return -1;
  *decoded = status.decoded;
  *ais_words = status.ais_words;
  *tx_mode = status.tx_mode;
  *rx_mode = status.rx_mode;
  *first_mfas = status.first_mfas;
  *between = status.between;
  return 0;
}

/* Frame rows of an RS block that arrived in sync but were not RS decoded, and what a decode would have fixed */
int cgf_regen_dpi_block_held(void *regen, int block, int *rows, int *symbols) {
  cgf_regen_block status;
  if (cgf_regen_block_status((cgf_regen *)regen, block, &status)) return -1;
  *rows = status.rs_held_rows;
  *symbols = status.rs_held_symbols;
  return 0;
}

void *cgf_regen_dpi_check_new(void) { return cgf_regen_check_new(); }

void cgf_regen_dpi_check_free(void *check) { cgf_regen_check_free((cgf_regen_check *)check); }

void cgf_regen_dpi_check_push(void *check, const svBitVecVal *line, int mode) {
  uint8_t word[CGF_WORD_BYTES];
  vec_to_bytes(line, word);
  cgf_regen_check_push((cgf_regen_check *)check, word, mode);
}

void cgf_regen_dpi_check_counts(void *check, int *sfec_blocks, int *sfec_bad, int *reserved_bad, int *rs_rows,
                                int *rs_bad, int *zero_rows, int *zero_bad) {
  cgf_regen_check_counts counts;
  cgf_regen_check_counts_get((const cgf_regen_check *)check, &counts);
  *sfec_blocks = (int)counts.sfec_blocks;
  *sfec_bad = (int)counts.sfec_bad;
  *reserved_bad = (int)counts.reserved_bad;
  *rs_rows = (int)counts.rs_rows;
  *rs_bad = (int)counts.rs_bad;
  *zero_rows = (int)counts.zero_rows;
  *zero_bad = (int)counts.zero_bad;
}

void cgf_regen_dpi_check_frames(void *check, int *frames, int *cut_frames, int *frames_bad, int *slips, int *votes,
                                int *votes_rs, int *ais_frames, int *ais_ann_bad) {
  cgf_regen_check_counts counts;
  cgf_regen_check_counts_get((const cgf_regen_check *)check, &counts);
  *frames = (int)counts.frames;
  *cut_frames = (int)counts.cut_frames;
  *frames_bad = (int)counts.frames_bad;
  *slips = (int)counts.slips;
  *votes = (int)counts.votes;
  *votes_rs = (int)counts.votes_rs;
  *ais_frames = (int)counts.ais_frames;
  *ais_ann_bad = (int)counts.ais_ann_bad;
}

#ifdef __cplusplus
}
#endif
