/* Finds a seeded block in which reverting undoes the fallout of a miscorrected four-error row */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

#define ITERATIONS 7

static int row_errors(const cgf_pattern *pat, int row, int *cols) {
  int count = 0;
  int i;
  for (i = 0; i < pat->count; i++)
    if (pat->row[i] == row) {
      if (count < 4) cols[count] = pat->col[i];
      count++;
    }
  return count;
}

/* Rows with exactly four errors that row pass 1 accepts */
static int miscorrected_rows(const cgf_pattern *pat, uint8_t *miscorrected) {
  static int per_row[CGF_ROWS];
  int found = 0;
  int r;
  int i;

  memset(per_row, 0, sizeof(per_row));
  for (i = 0; i < pat->count; i++) per_row[pat->row[i]]++;
  for (r = 0; r < CGF_ROWS; r++) {
    int cols[4];
    uint32_t syn = 0;
    int nerr;
    int degree[3];
    int e;
    if (per_row[r] != 4) continue;
    row_errors(pat, r, cols);
    for (e = 0; e < 4; e++) syn ^= cgf_syn_of_degree(CGF_ROW_DEG_MAX - cols[e]);
    if (cgf_bch_decode(syn, cgf_row_len(r), &nerr, degree)) continue;
    miscorrected[r] = 1;
    found++;
  }
  return found;
}

/* Rows whose bits differ from the injected errors after a decode */
static void wrong_rows(const cgf_dec *dec, const cgf_pattern *pat, const uint8_t *candidate, uint8_t *wrong) {
  static int cols[CGF_ROWS][4];
  int r;
  int c;
  int e;

  memset(wrong, 0, CGF_ROWS);
  for (r = 0; r < CGF_ROWS; r++) {
    int flips = 0;
    int hits = 0;
    if (!candidate[r]) continue;
    row_errors(pat, r, cols[r]);
    for (c = 0; c < CGF_COLS; c++) flips += cgf_dec_flip(dec, r, c);
    for (e = 0; e < 4; e++) hits += cgf_dec_flip(dec, r, cols[r][e]);
    wrong[r] = hits != 4 || flips != 4;
  }
}

/* First undo on a candidate row that the same column does not make again in its pass */
static int lasting_undo(const cgf_dec *dec, const uint8_t *candidate, int *pass_out, int *col_out) {
  int pass;
  int c;
  int e;
  int f;
  for (pass = 2; pass <= ITERATIONS; pass++)
    for (c = 0; c < CGF_COLS; c++)
      for (e = 0; e < 3; e++) {
        int row = cgf_dec_undo(dec, pass, c, e);
        int redone = 0;
        if (row < 0 || !candidate[row]) continue;
        for (f = 0; f < 3; f++) redone |= cgf_dec_rec(dec, pass, c, f) == row;
        if (redone) continue;
        *pass_out = pass;
        *col_out = c;
        return row;
      }
  return -1;
}

int main(int argc, char **argv) {
  uint64_t seed = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;
  double ber = argc > 2 ? atof(argv[2]) : 4.0e-3;
  long blocks = argc > 3 ? atol(argv[3]) : 2000;
  int write = argc > 4 && !strcmp(argv[4], "write");
  cgf_dec *dec;
  cgf_pattern pat;
  static uint8_t miscorrected[CGF_ROWS];
  static uint8_t wrong_off[CGF_ROWS];
  long block;

  cgf_init();
  dec = cgf_dec_new();
  cgf_pattern_init(&pat);
  for (block = 0; block < blocks; block++) {
    cgf_dec_result on;
    cgf_dec_result off;
    int row;
    int pass = 0;
    int col = 0;
    int i;

    /* without reverting a miscorrected four-error row ends wrong */
    cgf_pattern_block(&pat, seed, block, ber);
    memset(miscorrected, 0, sizeof(miscorrected));
    if (!miscorrected_rows(&pat, miscorrected)) continue;
    cgf_dec_load_pattern(dec, &pat);
    cgf_dec_run(dec, CGF_RVT_OFF, ITERATIONS, &off);
    if (!off.uncorr && !off.residual) continue;
    wrong_rows(dec, &pat, miscorrected, wrong_off);

    /* with reverting the block decodes after an undo on that row that is not made again */
    cgf_dec_load_pattern(dec, &pat);
    cgf_dec_run(dec, CGF_RVT_ON, ITERATIONS, &on);
    if (on.uncorr || on.residual) continue;
    row = lasting_undo(dec, wrong_off, &pass, &col);
    if (row < 0) continue;

    if (!write) {
      printf("block %ld errors %d: reverting on clean (reverts %ld, row %d undone at column %d in column pass %d),"
             " off uncorr %d residual %ld\n",
             block, pat.count, on.reverts, row, col, pass, off.uncorr, off.residual);
      continue;
    }
    printf("# Block %ld of seed %llu at BER %.2e, written by cgf_revert_case %llu %.2e %ld write\n", block,
           (unsigned long long)seed, ber, (unsigned long long)seed, ber, block + 1);
    printf("# Row %d holds four errors that row pass 1 miscorrects. Column pass %d undoes a tentative flip on it at "
           "column %d and does not make it again. The block decodes with reverting, and without it the row ends wrong "
           "and the block is %s with %ld residual errors\n",
           row, pass, col, off.uncorr ? "flagged" : "not flagged", off.residual);
    for (i = 0; i < pat.count; i++) printf("%d %d\n", pat.row[i], pat.col[i]);
    return 0;
  }
  return write;
}
