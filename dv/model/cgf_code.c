/* Product encoder, array positions and the seeded error patterns */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

/* Array positions */

void cgf_info_pos(long q, int *row, int *col) {
  long k = q + CGF_VZ;
  *row = (int)(k / CGF_INFO_COLS);
  *col = (int)(k % CGF_INFO_COLS);
}

/* Parity stream bit t; returns 0 for the reserved tail */
int cgf_stream_pos(int t, int *row, int *col) {
  if (t < CGF_ROW_PAR_BITS) {
    *row = t / CGF_PAR;
    *col = CGF_INFO_COLS + t % CGF_PAR;
    return 1;
  }
  t -= CGF_ROW_PAR_BITS;
  if (t < CGF_COLS * CGF_PAR) {
    *col = t / CGF_PAR;
    *row = CGF_INFO_ROWS + t % CGF_PAR;
    return 1;
  }
  return 0;
}

/* Code bit n: information bits first, then the parity stream */
int cgf_code_pos(long n, int *row, int *col) {
  if (n < 0 || n >= CGF_CODE_BITS) return 0;
  if (n < CGF_INFO_BITS) {
    cgf_info_pos(n, row, col);
    return 1;
  }
  return cgf_stream_pos((int)(n - CGF_INFO_BITS), row, col);
}

long cgf_pos_code(int row, int col) {
  if (row < CGF_INFO_ROWS && col < CGF_INFO_COLS) {
    long k = (long)row * CGF_INFO_COLS + col;
    return k < CGF_VZ ? -1 : k - CGF_VZ;
  }
  if (row < CGF_INFO_ROWS) return CGF_INFO_BITS + (long)row * CGF_PAR + (col - CGF_INFO_COLS);
  return CGF_INFO_BITS + CGF_ROW_PAR_BITS + (long)col * CGF_PAR + (row - CGF_INFO_ROWS);
}

/* Line bit of code bit n, counted from the first bit of the block's first frame */
long cgf_code_line_bit(long n) {
  long frow;
  long lane;
  long bit;

  if (n < CGF_INFO_BITS) {
    long word = n / 512;
    long info_lane = (word % CGF_FRAME_INFO_WORDS) * 4 + (n % 512) / CGF_LANE_BITS;
    frow = (word / CGF_FRAME_INFO_WORDS) * CGF_FRAME_ROWS + info_lane / CGF_INFO_LANES;
    lane = info_lane % CGF_INFO_LANES;
    bit = n % CGF_LANE_BITS;
  } else {
    long t = n - CGF_INFO_BITS;
    frow = CGF_PAR_LAG + t / CGF_STREAM_FROW_BITS;
    lane = CGF_INFO_LANES + (t % CGF_STREAM_FROW_BITS) / CGF_LANE_BITS;
    bit = t % CGF_LANE_BITS;
  }
  return frow * CGF_FROW_BITS + lane * CGF_LANE_BITS + bit;
}

/* Encoder */

void cgf_array_set_info(uint8_t *array, const uint8_t *info_bits) {
  long q;
  int r;
  int c;

  memset(array, 0, CGF_ARRAY_BITS);
  for (q = 0; q < CGF_INFO_BITS; q++) {
    cgf_info_pos(q, &r, &c);
    array[r * CGF_COLS + c] = info_bits[q] & 1;
  }
}

void cgf_array_get_info(const uint8_t *array, uint8_t *info_bits) {
  long q;
  int r;
  int c;

  for (q = 0; q < CGF_INFO_BITS; q++) {
    cgf_info_pos(q, &r, &c);
    info_bits[q] = array[r * CGF_COLS + c];
  }
}

void cgf_enc_array(uint8_t *array) {
  uint8_t column[CGF_INFO_ROWS];
  int r;
  int c;
  int j;

  for (r = 0; r < CGF_INFO_ROWS; r++) {
    uint8_t *line = array + (long)r * CGF_COLS;
    uint32_t par = cgf_bch_parity(line, CGF_INFO_COLS);
    for (j = 0; j < CGF_PAR; j++) line[CGF_COLS - 1 - j] = (par >> j) & 1;
  }

  for (c = 0; c < CGF_COLS; c++) {
    uint32_t par;
    for (r = 0; r < CGF_INFO_ROWS; r++) column[r] = array[(long)r * CGF_COLS + c];
    par = cgf_bch_parity(column, CGF_INFO_ROWS);
    for (j = 0; j < CGF_PAR; j++) array[(long)(CGF_ROWS - 1 - j) * CGF_COLS + c] = (par >> j) & 1;
  }
}

void cgf_array_to_stream(const uint8_t *array, uint8_t *stream) {
  int t;
  int r;
  int c;

  memset(stream, 0, CGF_STREAM_BITS);
  for (t = 0; t < CGF_CODE_PAR_BITS; t++) {
    cgf_stream_pos(t, &r, &c);
    stream[t] = array[(long)r * CGF_COLS + c];
  }
}

void cgf_array_from_stream(uint8_t *array, const uint8_t *stream) {
  int t;
  int r;
  int c;

  for (t = 0; t < CGF_CODE_PAR_BITS; t++) {
    cgf_stream_pos(t, &r, &c);
    array[(long)r * CGF_COLS + c] = stream[t] & 1;
  }
}

/* Seeded error patterns */

static uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

/* Uniform in (0, 1] */
static double uniform(uint64_t *state) { return (double)((splitmix64(state) >> 11) + 1) * 0x1.0p-53; }

/* Errors over the block's code bits, with gaps drawn geometrically */
static long next_gap(uint64_t *state, double log_keep) {
  double g = floor(log(uniform(state)) / log_keep);
  return g > 4.0e9 ? 4000000000L : (long)g;
}

void cgf_pattern_init(cgf_pattern *pat) { memset(pat, 0, sizeof(*pat)); }

void cgf_pattern_free(cgf_pattern *pat) {
  free(pat->row);
  free(pat->col);
  memset(pat, 0, sizeof(*pat));
}

static void pattern_add(cgf_pattern *pat, int row, int col) {
  if (pat->count == pat->capacity) {
    pat->capacity = pat->capacity ? 2 * pat->capacity : 4096;
    pat->row = (int *)realloc(pat->row, sizeof(int) * pat->capacity);
    pat->col = (int *)realloc(pat->col, sizeof(int) * pat->capacity);
    if (!pat->row || !pat->col) abort();
  }
  pat->row[pat->count] = row;
  pat->col[pat->count] = col;
  pat->count++;
}

void cgf_pattern_block(cgf_pattern *pat, uint64_t seed, long block, double ber) {
  uint64_t state = seed * 0x2545f4914f6cdd1dull ^ (uint64_t)block * 0x9e3779b97f4a7c15ull;
  double log_keep;
  long n;
  int r = 0;
  int c = 0;

  pat->count = 0;
  splitmix64(&state);
  if (ber <= 0.0) return;
  if (ber >= 1.0) {
    for (n = 0; n < CGF_CODE_BITS; n++) {
      cgf_code_pos(n, &r, &c);
      pattern_add(pat, r, c);
    }
    return;
  }
  log_keep = log1p(-ber);
  for (n = next_gap(&state, log_keep); n < CGF_CODE_BITS; n += 1 + next_gap(&state, log_keep)) {
    cgf_code_pos(n, &r, &c);
    pattern_add(pat, r, c);
  }
}
