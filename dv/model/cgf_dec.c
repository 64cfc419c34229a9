/* Iterative product decoder with dynamic reverting, whole half-passes at a time */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

#define SNAP_WORDS (CGF_ROWS + CGF_COLS)
#define MAX_BOUNDARIES (2 * CGF_MAX_ITER + 1)

struct cgf_dec {
  uint32_t sr[CGF_ROWS];
  uint32_t sc[CGF_COLS];
  uint8_t flip[CGF_ARRAY_BITS];
  long flips;

  /* received data, either a whole array or an error pattern on the zero codeword */
  uint8_t rx[CGF_ARRAY_BITS];
  int have_rx;
  const cgf_pattern *pat;

  /* reverting state */
  int rules;
  uint8_t load_zero[CGF_ROWS];
  uint8_t mark[CGF_ROWS];
  uint8_t clean[CGF_ROWS];
  uint8_t suspect[CGF_COLS];
  int16_t rec_prev[CGF_COLS][3];
  int16_t rec_cur[CGF_COLS][3];
  uint8_t restored[CGF_COLS][3];
  uint8_t nrec_prev[CGF_COLS];
  uint8_t nrec_cur[CGF_COLS];

  /* per-pass copies for unit testbenches, index 0 unused */
  uint8_t mark_log[CGF_MAX_ITER + 1][CGF_ROWS];
  uint8_t clean_log[CGF_MAX_ITER + 1][CGF_ROWS];
  int16_t rec_log[CGF_MAX_ITER + 1][CGF_COLS][3];
  uint8_t nrec_log[CGF_MAX_ITER + 1][CGF_COLS];
  int16_t undo_log[CGF_MAX_ITER + 1][CGF_COLS][3];
  uint8_t nundo_log[CGF_MAX_ITER + 1][CGF_COLS];
  uint8_t veto_log[CGF_MAX_ITER + 1][CGF_COLS];
  int passes;

  uint32_t snap[MAX_BOUNDARIES][SNAP_WORDS];
  int boundaries;
  long reverts;
  long withheld;
  long vetoes;

  /* dead-pattern flag: components quiet after their last pass, three-flip lanes of the running
     half-pass, and the crossings that any flip and a flip of another lane hit */
  uint8_t row_quiet[CGF_ROWS];
  uint8_t col_quiet[CGF_COLS];
  uint8_t row_hit[CGF_ROWS];
  uint8_t row_mixed[CGF_ROWS];
  uint8_t col_hit[CGF_COLS];
  uint8_t col_mixed[CGF_COLS];
  uint8_t dead_log[2 * CGF_MAX_ITER + 1];
  long dead;
};

cgf_dec *cgf_dec_new(void) {
  cgf_dec *dec = (cgf_dec *)calloc(1, sizeof(*dec));
  cgf_init();
  if (!dec) abort();
  return dec;
}

void cgf_dec_free(cgf_dec *dec) { free(dec); }

static void reset_state(cgf_dec *dec) {
  memset(dec->flip, 0, sizeof(dec->flip));
  dec->flips = 0;
  dec->boundaries = 0;
  dec->pat = NULL;
  dec->have_rx = 0;
}

void cgf_dec_load_array(cgf_dec *dec, const uint8_t *rx_array) {
  int r;
  int c;

  reset_state(dec);
  memcpy(dec->rx, rx_array, CGF_ARRAY_BITS);
  dec->have_rx = 1;
  memset(dec->sc, 0, sizeof(dec->sc));
  for (r = 0; r < CGF_ROWS; r++) {
    const uint8_t *line = rx_array + (long)r * CGF_COLS;
    uint32_t row_syn = 0;
    uint32_t cross = cgf_syn_of_degree(CGF_COL_DEG_MAX - r);
    for (c = 0; c < CGF_COLS; c++)
      if (line[c] & 1) {
        row_syn ^= cgf_syn_of_degree(CGF_ROW_DEG_MAX - c);
        dec->sc[c] ^= cross;
      }
    dec->sr[r] = row_syn;
  }
}

void cgf_dec_load_pattern(cgf_dec *dec, const cgf_pattern *pat) {
  int i;

  reset_state(dec);
  dec->pat = pat;
  memset(dec->sr, 0, sizeof(dec->sr));
  memset(dec->sc, 0, sizeof(dec->sc));
  for (i = 0; i < pat->count; i++) {
    dec->sr[pat->row[i]] ^= cgf_syn_of_degree(CGF_ROW_DEG_MAX - pat->col[i]);
    dec->sc[pat->col[i]] ^= cgf_syn_of_degree(CGF_COL_DEG_MAX - pat->row[i]);
  }
}

void cgf_dec_load_syndromes(cgf_dec *dec, const uint32_t *sr, const uint32_t *sc) {
  reset_state(dec);
  memcpy(dec->sr, sr, sizeof(dec->sr));
  memcpy(dec->sc, sc, sizeof(dec->sc));
}

static void toggle(cgf_dec *dec, int row, int col) {
  uint8_t *bit = &dec->flip[(long)row * CGF_COLS + col];
  *bit ^= 1;
  dec->flips += *bit ? 1 : -1;
}

static void take_snapshot(cgf_dec *dec) {
  uint32_t *snap = dec->snap[dec->boundaries++];
  memcpy(snap, dec->sr, sizeof(dec->sr));
  memcpy(snap + CGF_ROWS, dec->sc, sizeof(dec->sc));
}

/* Dead-pattern rule. A component quiet after its last pass that took flips in the crossing
   half-pass only from three-flip decodes onto quiet crossings, and reads zero again, holds a
   codeword of flips that no error asked for. The flag never changes a flip. */
static int flags_dead(int rules) { return rules == CGF_RVT_LOAD_VETO || rules == CGF_RVT_VETO_WITHHOLD; }

static void dead_check(cgf_dec *dec, int half_pass, int quiet, int hit, int mixed, int zero_in) {
  if (half_pass > 2 && quiet && hit && !mixed && zero_in) {
    dec->dead_log[half_pass]++;
    dec->dead++;
  }
}

static int tentative_entry(const cgf_dec *dec, int row, int col) {
  int e;
  for (e = 0; e < dec->nrec_prev[col]; e++)
    if (dec->rec_prev[col][e] == row) return e;
  return -1;
}

static void row_pass(cgf_dec *dec, int pass, int reverting) {
  int r;
  int e;

  if (reverting) {
    memset(dec->mark, 0, sizeof(dec->mark));
    memset(dec->restored, 0, sizeof(dec->restored));
  }
  for (r = 0; r < CGF_ROWS; r++) {
    int nerr;
    int degree[3];
    int flips_back = 0;
    int triple;

    dead_check(dec, 2 * pass - 1, dec->row_quiet[r], dec->row_hit[r], dec->row_mixed[r], !dec->sr[r]);
    dec->row_quiet[r] = 1;
    dec->row_hit[r] = 0;
    dec->row_mixed[r] = 0;
    if (!dec->sr[r]) continue;
    if (cgf_bch_decode(dec->sr[r], cgf_row_len(r), &nerr, degree)) {
      dec->row_quiet[r] = 0;
      /* a failing row that was clean in the last column pass holds bad tentative flips */
      if (reverting && pass > 1 && dec->clean[r]) dec->mark[r] = 1;
      continue;
    }

    /* flip-back rule: a decode that would restore a tentative bit counts as a failure */
    if (dec->rules == CGF_RVT_FLIP_BACK && pass > 1 && dec->clean[r])
      for (e = 0; e < nerr; e++) flips_back |= tentative_entry(dec, r, CGF_ROW_DEG_MAX - degree[e]) >= 0;
    if (flips_back) {
      dec->mark[r] = 1;
      continue;
    }

    triple = pass > 1 && nerr == 3;
    for (e = 0; e < nerr; e++) triple &= dec->col_quiet[CGF_ROW_DEG_MAX - degree[e]];
    for (e = 0; e < nerr; e++) {
      int c = CGF_ROW_DEG_MAX - degree[e];
      int entry = pass > 1 && dec->clean[r] ? tentative_entry(dec, r, c) : -1;
      dec->col_hit[c] = 1;
      dec->col_mixed[c] |= !triple;
      if (entry >= 0) dec->restored[c][entry] = 1;
      toggle(dec, r, c);
      dec->sc[c] ^= cgf_syn_of_degree(CGF_COL_DEG_MAX - r);
    }
    dec->sr[r] = 0;
  }
}

static int vetoes_load_zero(int rules) { return rules == CGF_RVT_LOAD_VETO || rules == CGF_RVT_VETO_WITHHOLD; }

static int withholds_last(int rules) {
  return rules == CGF_RVT_FAILED_ROW || rules == CGF_RVT_WHOLE_COLUMN || rules == CGF_RVT_FLIP_BACK ||
         rules == CGF_RVT_VETO_WITHHOLD;
}

static void col_pass(cgf_dec *dec, int pass, int iterations, int reverting) {
  int r;
  int c;
  int e;

  if (reverting) {
    for (r = 0; r < CGF_ROWS; r++) dec->clean[r] = !dec->sr[r] || dec->mark[r];
    memcpy(dec->clean_log[pass], dec->clean, sizeof(dec->clean));
  }

  /* whole-column rule: one marked row makes the column's whole record suspect */
  for (c = 0; c < CGF_COLS; c++) {
    dec->suspect[c] = 0;
    for (e = 0; e < dec->nrec_prev[c]; e++) dec->suspect[c] |= dec->mark[dec->rec_prev[c][e]];
  }

  for (c = 0; c < CGF_COLS; c++) {
    uint32_t row_cross = cgf_syn_of_degree(CGF_ROW_DEG_MAX - c);
    int nerr;
    int degree[3];
    int rows[3];
    int touches_clean = 0;
    int touches_load_zero = 0;
    int triple;

    /* undo the previous pass's records before the column is decoded */
    dec->nrec_cur[c] = 0;
    if (reverting && pass > 1) {
      for (e = 0; e < dec->nrec_prev[c]; e++) {
        int undo;
        r = dec->rec_prev[c][e];
        if (dec->rules == CGF_RVT_WHOLE_COLUMN) undo = dec->suspect[c] && !dec->restored[c][e];
        else undo = dec->mark[r];
        if (!undo) continue;
        dec->undo_log[pass][c][dec->nundo_log[pass][c]++] = (int16_t)r;
        dec->reverts++;
        toggle(dec, r, c);
        dec->sc[c] ^= cgf_syn_of_degree(CGF_COL_DEG_MAX - r);
        dec->sr[r] ^= row_cross;
      }
    }

    /* an undone row failed in the row pass, so it is never quiet and its hits do not matter */
    dead_check(dec, 2 * pass, dec->col_quiet[c], dec->col_hit[c], dec->col_mixed[c], !dec->sc[c]);
    dec->col_hit[c] = 0;
    dec->col_mixed[c] = 0;
    dec->col_quiet[c] = 1;
    if (!dec->sc[c]) continue;
    dec->col_quiet[c] = 0;
    if (cgf_bch_decode(dec->sc[c], cgf_col_len(c), &nerr, degree)) continue;
    for (e = 0; e < nerr; e++) {
      rows[e] = CGF_COL_DEG_MAX - degree[e];
      if (!reverting) continue;
      touches_clean |= dec->clean[rows[e]];
      touches_load_zero |= dec->load_zero[rows[e]];
    }

    /* veto: a row with a zero syndrome at load has no error for this flip to correct */
    if (vetoes_load_zero(dec->rules) && touches_load_zero) {
      dec->vetoes++;
      dec->veto_log[pass][c] = 1;
      if (pass == iterations) dec->withheld++;
      continue;
    }

    /* earlier sets: no later row pass can confirm a flip on a clean row */
    if (withholds_last(dec->rules) && pass == iterations && touches_clean) {
      dec->withheld++;
      dec->veto_log[pass][c] = 1;
      continue;
    }

    triple = nerr == 3;
    for (e = 0; e < nerr; e++) triple &= dec->clean[rows[e]];
    dec->col_quiet[c] = 1;

    /* the last column pass records nothing, because no pass reads it */
    for (e = 0; e < nerr; e++) {
      dec->row_hit[rows[e]] = 1;
      dec->row_mixed[rows[e]] |= !triple;
      toggle(dec, rows[e], c);
      dec->sr[rows[e]] ^= row_cross;
      if (reverting && dec->clean[rows[e]] && pass < iterations)
        dec->rec_cur[c][dec->nrec_cur[c]++] = (int16_t)rows[e];
    }
    dec->sc[c] = 0;
  }

  if (reverting) {
    memcpy(dec->rec_prev, dec->rec_cur, sizeof(dec->rec_prev));
    memcpy(dec->nrec_prev, dec->nrec_cur, sizeof(dec->nrec_prev));
    memcpy(dec->rec_log[pass], dec->rec_cur, sizeof(dec->rec_cur));
    memcpy(dec->nrec_log[pass], dec->nrec_cur, sizeof(dec->nrec_cur));
  }
}

void cgf_dec_run(cgf_dec *dec, int reverting, int iterations, cgf_dec_result *res) {
  int pass;
  int r;
  int c;
  long i;

  if (iterations < 1) iterations = 1;
  if (iterations > CGF_MAX_ITER) iterations = CGF_MAX_ITER;
  dec->rules = reverting == CGF_RVT_ON ? CGF_RVT_DEFAULT : reverting;
  if (dec->rules < CGF_RVT_OFF || dec->rules > CGF_RVT_LAST) abort();
  reverting = dec->rules != CGF_RVT_OFF;
  for (r = 0; r < CGF_ROWS; r++) dec->load_zero[r] = !dec->sr[r];
  memset(dec->mark, 0, sizeof(dec->mark));
  memset(dec->clean, 0, sizeof(dec->clean));
  memset(dec->nrec_prev, 0, sizeof(dec->nrec_prev));
  memset(dec->mark_log, 0, sizeof(dec->mark_log));
  memset(dec->clean_log, 0, sizeof(dec->clean_log));
  memset(dec->nrec_log, 0, sizeof(dec->nrec_log));
  memset(dec->nundo_log, 0, sizeof(dec->nundo_log));
  memset(dec->veto_log, 0, sizeof(dec->veto_log));
  memset(dec->row_quiet, 0, sizeof(dec->row_quiet));
  memset(dec->col_quiet, 0, sizeof(dec->col_quiet));
  memset(dec->row_hit, 0, sizeof(dec->row_hit));
  memset(dec->row_mixed, 0, sizeof(dec->row_mixed));
  memset(dec->col_hit, 0, sizeof(dec->col_hit));
  memset(dec->col_mixed, 0, sizeof(dec->col_mixed));
  memset(dec->dead_log, 0, sizeof(dec->dead_log));
  dec->dead = 0;
  dec->passes = iterations;
  dec->reverts = 0;
  dec->withheld = 0;
  dec->vetoes = 0;

  dec->boundaries = 0;
  take_snapshot(dec);
  for (pass = 1; pass <= iterations; pass++) {
    row_pass(dec, pass, reverting);
    if (reverting) memcpy(dec->mark_log[pass], dec->mark, sizeof(dec->mark));
    take_snapshot(dec);
    col_pass(dec, pass, iterations, reverting);
    take_snapshot(dec);
  }

  res->uncorr = 0;
  for (r = 0; r < CGF_ROWS; r++) res->uncorr |= dec->sr[r] != 0;
  for (c = 0; c < CGF_COLS; c++) res->uncorr |= dec->sc[c] != 0;
  if (flags_dead(dec->rules)) res->uncorr |= dec->dead != 0;
  res->dead = dec->dead;
  res->flips = dec->flips;
  res->reverts = dec->reverts;
  res->withheld = dec->withheld;
  res->vetoes = dec->vetoes;
  res->ones = 0;
  res->zeros = 0;
  res->residual = -1;

  if (dec->have_rx) {
    for (i = 0; i < CGF_ARRAY_BITS; i++)
      if (dec->flip[i]) {
        if (dec->rx[i]) res->ones++;
        else res->zeros++;
      }
  } else if (dec->pat) {
    /* zero codeword: a flipped error position is a corrected one */
    for (i = 0; i < dec->pat->count; i++)
      res->ones += dec->flip[(long)dec->pat->row[i] * CGF_COLS + dec->pat->col[i]];
    res->zeros = dec->flips - res->ones;
    res->residual = (dec->pat->count - res->ones) + res->zeros;
  }
}

int cgf_dec_flip(const cgf_dec *dec, int row, int col) { return dec->flip[(long)row * CGF_COLS + col]; }

const uint8_t *cgf_dec_bitmap(const cgf_dec *dec) { return dec->flip; }

int cgf_dec_boundaries(const cgf_dec *dec) { return dec->boundaries; }

uint32_t cgf_dec_snap_row(const cgf_dec *dec, int boundary, int row) {
  if (boundary < 0 || boundary >= dec->boundaries || row < 0 || row >= CGF_ROWS) return 0;
  return dec->snap[boundary][row];
}

uint32_t cgf_dec_snap_col(const cgf_dec *dec, int boundary, int col) {
  if (boundary < 0 || boundary >= dec->boundaries || col < 0 || col >= CGF_COLS) return 0;
  return dec->snap[boundary][CGF_ROWS + col];
}

static int pass_ok(const cgf_dec *dec, int pass) { return pass >= 1 && pass <= dec->passes; }

int cgf_dec_mark(const cgf_dec *dec, int pass, int row) {
  if (!pass_ok(dec, pass) || row < 0 || row >= CGF_ROWS) return -1;
  return dec->mark_log[pass][row];
}

int cgf_dec_clean(const cgf_dec *dec, int pass, int row) {
  if (!pass_ok(dec, pass) || row < 0 || row >= CGF_ROWS) return -1;
  return dec->clean_log[pass][row];
}

int cgf_dec_rec(const cgf_dec *dec, int pass, int col, int entry) {
  if (!pass_ok(dec, pass) || col < 0 || col >= CGF_COLS || entry < 0 || entry >= dec->nrec_log[pass][col]) return -1;
  return dec->rec_log[pass][col][entry];
}

/* every record entry is a tentative flip */
int cgf_dec_rec_tentative(const cgf_dec *dec, int pass, int col, int entry) {
  return cgf_dec_rec(dec, pass, col, entry) < 0 ? -1 : 1;
}

int cgf_dec_undo(const cgf_dec *dec, int pass, int col, int entry) {
  if (!pass_ok(dec, pass) || col < 0 || col >= CGF_COLS || entry < 0 || entry >= dec->nundo_log[pass][col]) return -1;
  return dec->undo_log[pass][col][entry];
}

int cgf_dec_vetoed(const cgf_dec *dec, int pass, int col) {
  if (!pass_ok(dec, pass) || col < 0 || col >= CGF_COLS) return -1;
  return dec->veto_log[pass][col];
}

int cgf_dec_load_zero(const cgf_dec *dec, int row) {
  if (row < 0 || row >= CGF_ROWS) return -1;
  return dec->load_zero[row];
}

/* the last column pass's vetoes, which the old rule sets called withheld */
int cgf_dec_withheld(const cgf_dec *dec, int col) {
  if (col < 0 || col >= CGF_COLS) return -1;
  return dec->veto_log[dec->passes][col];
}

/* dead components found in a half-pass, 1 to 2 * iterations */
int cgf_dec_dead(const cgf_dec *dec, int half_pass) {
  if (half_pass < 1 || half_pass > 2 * dec->passes) return -1;
  return dec->dead_log[half_pass];
}
