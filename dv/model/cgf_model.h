/* Cagayan-FEC C reference model */
#ifndef CGF_MODEL_H
#define CGF_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Field and product code */
#define CGF_M 10
#define CGF_Q 1023
#define CGF_ROWS 1016
#define CGF_COLS 1023
#define CGF_PAR 30
#define CGF_VZ 154
#define CGF_INFO_ROWS 986
#define CGF_INFO_COLS 993
#define CGF_INFO_BITS 978944
#define CGF_ROW_PAR_BITS 29580
#define CGF_CODE_PAR_BITS 60270
#define CGF_CODE_BITS (CGF_INFO_BITS + CGF_CODE_PAR_BITS)
#define CGF_ARRAY_BITS (CGF_ROWS * CGF_COLS)
#define CGF_ROW_DEG_MAX 1022
#define CGF_COL_DEG_MAX 1015
#define CGF_MAX_ITER 10

/* Frame and block */
#define CGF_WORD_BYTES 64
#define CGF_LANE_BYTES 16
#define CGF_LANE_BITS 128
#define CGF_ROW_LANES 255
#define CGF_INFO_LANES 239
#define CGF_FEC_LANES 16
#define CGF_FROW_BYTES 4080
#define CGF_FROW_BITS 32640
#define CGF_FRAME_ROWS 4
#define CGF_FRAME_WORDS 255
#define CGF_FRAME_BITS 130560
#define CGF_FRAME_INFO_WORDS 239
#define CGF_BLK_FRAMES 8
#define CGF_BLK_FROWS 32
#define CGF_BLK_INFO_WORDS 1912
#define CGF_PAR_LAG 18
#define CGF_STREAM_BITS 65536
#define CGF_STREAM_FROW_BITS 2048
#define CGF_FAS_BYTES 6
#define CGF_MFAS_BYTE 6

/* Line words after which a block slot counts as free again */
#define CGF_SLOT_FREE_WORDS 6000

/* RS(255,239) */
#define CGF_RS_N 255
#define CGF_RS_K 239
#define CGF_RS_T 8
#define CGF_RS_WAYS 16

/* FEC modes and the in-band announcement in frame row 0, byte 13 */
#define CGF_MODE_SFEC 0
#define CGF_MODE_RS 1
#define CGF_ANN_BYTE 13
#define CGF_ANN_NONE 63
#define CGF_LEAD_MIN 32
#define CGF_LEAD_MAX 62
#define CGF_VOTE_MIN 5

/* Syndrome word {S5, S3, S1}, S1 in bits 9:0 */
#define CGF_SYN_S1(s) ((unsigned)(s) & 0x3ffu)
#define CGF_SYN_S3(s) (((unsigned)(s) >> 10) & 0x3ffu)
#define CGF_SYN_S5(s) (((unsigned)(s) >> 20) & 0x3ffu)

void cgf_init(void);

/* GF(2^10), x^10+x^3+1 */
unsigned cgf_gf_mul(unsigned a, unsigned b);
unsigned cgf_gf_div(unsigned a, unsigned b);
unsigned cgf_gf_exp(int e);
int cgf_gf_log(unsigned a);
uint32_t cgf_syn_of_degree(int degree);

/* BCH(1023,993) component codec */
const uint8_t *cgf_bch_generator(void);
uint32_t cgf_bch_parity(const uint8_t *bits, int count);
uint32_t cgf_bch_syndrome(const uint8_t *bits, int count);
int cgf_bch_decode(uint32_t syn, int len, int *nerr, int degree[3]);
int cgf_row_len(int row);
int cgf_col_len(int col);

/* Array positions */
void cgf_info_pos(long q, int *row, int *col);
int cgf_stream_pos(int t, int *row, int *col);
int cgf_code_pos(long n, int *row, int *col);
long cgf_pos_code(int row, int col);
long cgf_code_line_bit(long n);

/* Product encoder on a ROWS x COLS byte array, one bit per byte */
void cgf_enc_array(uint8_t *array);
void cgf_array_set_info(uint8_t *array, const uint8_t *info_bits);
void cgf_array_get_info(const uint8_t *array, uint8_t *info_bits);
void cgf_array_to_stream(const uint8_t *array, uint8_t *stream);
void cgf_array_from_stream(uint8_t *array, const uint8_t *stream);

/* Seeded channel */
typedef struct {
  int count;
  int capacity;
  int *row;
  int *col;
} cgf_pattern;

void cgf_pattern_init(cgf_pattern *pat);
void cgf_pattern_free(cgf_pattern *pat);
void cgf_pattern_block(cgf_pattern *pat, uint64_t seed, long block, double ber);

typedef struct cgf_chan cgf_chan;
cgf_chan *cgf_chan_new(uint64_t seed, double ber);
void cgf_chan_free(cgf_chan *chan);
void cgf_chan_set_ber(cgf_chan *chan, double ber);
void cgf_chan_set_pattern(cgf_chan *chan, int on, uint64_t seed, double ber);
void cgf_chan_burst(cgf_chan *chan, long long start_bit, int length, int full);
void cgf_chan_offset(cgf_chan *chan, int bits);
int cgf_chan_apply(cgf_chan *chan, uint8_t *word_bytes);
long long cgf_chan_flips(const cgf_chan *chan);

/* Decoder in the syndrome domain */
typedef struct cgf_dec cgf_dec;

typedef struct {
  int uncorr;
  long flips;
  long ones;
  long zeros;
  long residual;
  long reverts;
  long withheld;
  long vetoes;
  long dead;
} cgf_dec_result;

/* Reverting rule sets, the reverting argument of cgf_dec_run and cgf_rx_new */
#define CGF_RVT_OFF 0
#define CGF_RVT_ON 1
#define CGF_RVT_FAILED_ROW 2
#define CGF_RVT_WHOLE_COLUMN 3
#define CGF_RVT_FLIP_BACK 4
#define CGF_RVT_LOAD_VETO 5
/* the failed-row set with one change each of the load veto set, for comparison */
#define CGF_RVT_NO_WITHHOLD 6
#define CGF_RVT_VETO_WITHHOLD 7
#define CGF_RVT_LAST CGF_RVT_VETO_WITHHOLD
#define CGF_RVT_DEFAULT CGF_RVT_LOAD_VETO

cgf_dec *cgf_dec_new(void);
void cgf_dec_free(cgf_dec *dec);
void cgf_dec_load_array(cgf_dec *dec, const uint8_t *rx_array);
void cgf_dec_load_pattern(cgf_dec *dec, const cgf_pattern *pat);
void cgf_dec_load_syndromes(cgf_dec *dec, const uint32_t *sr, const uint32_t *sc);
void cgf_dec_run(cgf_dec *dec, int reverting, int iterations, cgf_dec_result *res);
int cgf_dec_flip(const cgf_dec *dec, int row, int col);
const uint8_t *cgf_dec_bitmap(const cgf_dec *dec);
int cgf_dec_boundaries(const cgf_dec *dec);
uint32_t cgf_dec_snap_row(const cgf_dec *dec, int boundary, int row);
uint32_t cgf_dec_snap_col(const cgf_dec *dec, int boundary, int col);

/* Reverting state per pass k = 1 to iterations, -1 or 0 outside the run */
int cgf_dec_mark(const cgf_dec *dec, int pass, int row);
int cgf_dec_clean(const cgf_dec *dec, int pass, int row);
int cgf_dec_rec(const cgf_dec *dec, int pass, int col, int entry);
int cgf_dec_rec_tentative(const cgf_dec *dec, int pass, int col, int entry);
int cgf_dec_undo(const cgf_dec *dec, int pass, int col, int entry);
int cgf_dec_vetoed(const cgf_dec *dec, int pass, int col);
int cgf_dec_load_zero(const cgf_dec *dec, int row);
int cgf_dec_withheld(const cgf_dec *dec, int col);
int cgf_dec_dead(const cgf_dec *dec, int half_pass);

/* Transmit side: client info words in, line words out */
typedef struct cgf_tx cgf_tx;
cgf_tx *cgf_tx_new(void);
void cgf_tx_free(cgf_tx *tx);
int cgf_tx_push(cgf_tx *tx, const uint8_t *info_word, int sof);
int cgf_tx_pop(cgf_tx *tx, uint8_t *line_word);
int cgf_tx_slot(const cgf_tx *tx);
long cgf_tx_frames(const cgf_tx *tx);
int cgf_tx_request(cgf_tx *tx, int mode, int lead);
int cgf_tx_mode(const cgf_tx *tx);
void cgf_tx_hold(cgf_tx *tx, int mode);
int cgf_tx_pending(const cgf_tx *tx);
int cgf_tx_announce(const cgf_tx *tx);

/* Receive expectation: aligned line words in, corrected info words out */
typedef struct cgf_rx cgf_rx;
cgf_rx *cgf_rx_new(int reverting, int iterations);
void cgf_rx_free(cgf_rx *rx);
void cgf_rx_push(cgf_rx *rx, const uint8_t *line_word);
int cgf_rx_pop(cgf_rx *rx, uint8_t *info_word, int *sof, int *uncorr);
long cgf_rx_blocks(const cgf_rx *rx);
int cgf_rx_block_result(const cgf_rx *rx, long block, cgf_dec_result *res);
const cgf_dec *cgf_rx_block_dec(const cgf_rx *rx, long block);

/* Mode, bypass, RS counts and announcement vote of one received block */
typedef struct {
  int mode;
  int bypass;
  int rs_corrected;
  int rs_uncorr;
  int vote_mode;
  int vote_dist;
  int vote_count;
  int prev_mode;
} cgf_rx_block;

void cgf_rx_bypass(cgf_rx *rx, int on);
int cgf_rx_mode(const cgf_rx *rx);
void cgf_rx_hold(cgf_rx *rx, int mode, int prev_mode);
void cgf_rx_start_sync(cgf_rx *rx, int sync);
void cgf_rx_next_start(const cgf_rx *rx, int sync, int *mode, int *prev_mode);
long cgf_rx_started(const cgf_rx *rx);
int cgf_rx_row_skipped(const cgf_rx *rx, long block, int brow);
int cgf_rx_block_status(const cgf_rx *rx, long block, cgf_rx_block *status);

/* Regenerator: received line words in, transmit line words out */
typedef struct cgf_regen cgf_regen;

typedef struct {
  int decoded;
  int ais_words;
  int tx_mode;
  int rx_mode;
  int announce;
  int first_mfas;
  int between;
  long words;
  int rs_held_rows;
  int rs_held_symbols;
} cgf_regen_block;

typedef struct {
  int in_frame;
  int in_mf;
  int shift;
  int lof;
  int lof_seen;
  long hits;
  int frame_word;
  int mfas;
} cgf_regen_align;

cgf_regen *cgf_regen_new(int reverting, int iterations);
void cgf_regen_free(cgf_regen *regen);
/* aligned words, frame word 0 every 255 words from the first */
void cgf_regen_push(cgf_regen *regen, const uint8_t *line_word, int sync);
/* raw line words through the model's aligner, returns the word's sync flag */
int cgf_regen_push_raw(cgf_regen *regen, const uint8_t *line_word);
int cgf_regen_pop(cgf_regen *regen, uint8_t *line_word);
int cgf_regen_pop_block(cgf_regen *regen, uint8_t *line_word, long *block);
cgf_rx *cgf_regen_rx(cgf_regen *regen);
void cgf_regen_follow(cgf_regen *regen, int on);
void cgf_regen_lof_frames(cgf_regen *regen, int frames);
/* bypass request, taken by the next receive block start */
void cgf_regen_bypass(cgf_regen *regen, int on);
void cgf_regen_hold(cgf_regen *regen, int tx_mode, int rx_mode, int rx_prev_mode);
void cgf_regen_rx_modes(const cgf_regen *regen, int *mode, int *prev_mode);
int cgf_regen_tx_request(cgf_regen *regen, long block, int mode, int lead);
int cgf_regen_block_status(const cgf_regen *regen, long block, cgf_regen_block *status);
void cgf_regen_align_status(const cgf_regen *regen, cgf_regen_align *align);
/* Received info words as the terminal build outputs them. Flag bits: 0 frame start, 1 not corrected,
   2 out of frame at the first lane, 3 a lane out of frame or out of multiframe. */
void cgf_regen_client_on(cgf_regen *regen);
int cgf_regen_client_pop(cgf_regen *regen, uint8_t *info_word, int *flags);

/* The same word with its receive block, its index there, the line word that completed its first lane,
   counted from the first word pushed, and the bits in which it differs from the word as received */
typedef struct {
  int flags;
  int index;
  long block;
  long line;
  int fixed;
} cgf_regen_client_word;

int cgf_regen_client_pop_word(cgf_regen *regen, uint8_t *info_word, cgf_regen_client_word *word);

/* A receive block once its words are out: MFAS count of its first frame (-1 for filler), the slot given
   at that block start (-1 for none), its mode and bypass, its corrected RS codewords, and whether its
   super-FEC decode reached its words, with the decoder's flag and corrected ones and zeros.
   corrected_words counts the words in sync that leave other than received, once the block's frames have
   gone on to the framer. */
typedef struct {
  int first_mfas;
  int slot;
  int mode;
  int bypass;
  int rs_corrected;
  long corrected_words;
  int decoded;
  int uncorr;
  long ones;
  long zeros;
} cgf_regen_rx_info;

int cgf_regen_rx_block_info(const cgf_regen *regen, long block, cgf_regen_rx_info *info);

/* Transmitted stream check, the FEC mode of each block given with its words */
typedef struct cgf_regen_check cgf_regen_check;

typedef struct {
  long sfec_blocks;
  long sfec_bad;
  long reserved_bad;
  long rs_rows;
  long rs_bad;
  long zero_rows;
  long zero_bad;
  long frames;
  long cut_frames;
  long frames_bad;
  long slips;
  long votes;
  long votes_rs;
  long ais_frames;
  long ais_ann_bad;
} cgf_regen_check_counts;

cgf_regen_check *cgf_regen_check_new(void);
void cgf_regen_check_free(cgf_regen_check *check);
void cgf_regen_check_push(cgf_regen_check *check, const uint8_t *line_word, int mode);
int cgf_regen_check_pop(cgf_regen_check *check, uint8_t *info_word);
int cgf_regen_check_pop_mfas(cgf_regen_check *check, uint8_t *info_word, int *mfas);
void cgf_regen_check_counts_get(const cgf_regen_check *check, cgf_regen_check_counts *counts);

/* Scrambler */
void cgf_scramble_frame(uint8_t *frame_bytes);

/* G.709 RS(255,239), GF(256) x^8+x^4+x^3+x^2+1 */
void cgf_rs_encode(const uint8_t *msg, uint8_t *codeword);
int cgf_rs_decode(uint8_t *codeword, int *corrected);
void cgf_rs_encode_frow(uint8_t *frow);
int cgf_rs_decode_frow(uint8_t *frow, int *corrected, int *uncorr);

#ifdef __cplusplus
}
#endif

#endif
