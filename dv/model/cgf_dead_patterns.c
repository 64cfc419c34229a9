/* Seeded 4x4 dead patterns through the decoder, with and without reverting */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

#define SIDE 4
#define ITERATIONS 7

typedef struct {
  int rows[SIDE];
  int cols[SIDE];
} grid;

static uint64_t next_random(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static void draw_distinct(uint64_t *state, int *out, int limit) {
  int i;
  int j;
  for (i = 0; i < SIDE; i++) {
    int again;
    do {
      out[i] = (int)(next_random(state) % (uint64_t)limit);
      again = 0;
      for (j = 0; j < i; j++) again |= out[j] == out[i];
    } while (again);
  }
}

/* Pattern k of a seed. Row 0 holds the virtual zeros in columns 0 to 153, so such a draw is repeated */
static void draw_grid(uint64_t seed, int index, grid *gr) {
  uint64_t state = seed * 0x100000001b3ull + (uint64_t)index;
  int valid;
  do {
    int i;
    int j;
    draw_distinct(&state, gr->rows, CGF_ROWS);
    draw_distinct(&state, gr->cols, CGF_COLS);
    valid = 1;
    for (i = 0; i < SIDE; i++)
      for (j = 0; j < SIDE; j++) valid &= gr->rows[i] != 0 || gr->cols[j] >= CGF_VZ;
  } while (!valid);
}

static void grid_pattern(const grid *gr, cgf_pattern *pat) {
  int i;
  int j;
  if (pat->capacity < SIDE * SIDE) {
    pat->capacity = SIDE * SIDE;
    pat->row = realloc(pat->row, sizeof(int) * SIDE * SIDE);
    pat->col = realloc(pat->col, sizeof(int) * SIDE * SIDE);
    if (!pat->row || !pat->col) abort();
  }
  pat->count = 0;
  for (i = 0; i < SIDE; i++)
    for (j = 0; j < SIDE; j++) {
      pat->row[pat->count] = gr->rows[i];
      pat->col[pat->count] = gr->cols[j];
      pat->count++;
    }
}

/* Components of the pattern that a t=3 decode accepts on their own four errors */
static int accepted_components(const cgf_pattern *pat, const int *index, int is_row) {
  int accepted = 0;
  int k;
  for (k = 0; k < SIDE; k++) {
    uint32_t syn = 0;
    int nerr;
    int degree[3];
    int i;
    for (i = 0; i < pat->count; i++) {
      if (is_row && pat->row[i] == index[k]) syn ^= cgf_syn_of_degree(CGF_ROW_DEG_MAX - pat->col[i]);
      if (!is_row && pat->col[i] == index[k]) syn ^= cgf_syn_of_degree(CGF_COL_DEG_MAX - pat->row[i]);
    }
    accepted += !cgf_bch_decode(syn, is_row ? cgf_row_len(index[k]) : cgf_col_len(index[k]), &nerr, degree);
  }
  return accepted;
}

/* Grid plus seeded background errors of block k. A background error on a grid bit cancels it. */
static int cmp_pos(const void *a, const void *b) {
  long x = *(const long *)a;
  long y = *(const long *)b;
  return (x > y) - (x < y);
}

static void mixed_pattern(const grid *gr, uint64_t seed, int index, double ber, cgf_pattern *back,
                          cgf_pattern *pat) {
  long *pos;
  int n = 0;
  int i;
  int j;

  cgf_pattern_block(back, seed, index, ber);
  pos = malloc(sizeof(long) * (back->count + SIDE * SIDE));
  if (!pos) abort();
  for (i = 0; i < back->count; i++) pos[n++] = (long)back->row[i] * CGF_COLS + back->col[i];
  for (i = 0; i < SIDE; i++)
    for (j = 0; j < SIDE; j++) pos[n++] = (long)gr->rows[i] * CGF_COLS + gr->cols[j];
  qsort(pos, n, sizeof(long), cmp_pos);
  if (pat->capacity < n) {
    pat->capacity = n;
    pat->row = realloc(pat->row, sizeof(int) * n);
    pat->col = realloc(pat->col, sizeof(int) * n);
    if (!pat->row || !pat->col) abort();
  }
  pat->count = 0;
  for (i = 0; i < n; i++) {
    if (i + 1 < n && pos[i + 1] == pos[i]) {
      i++;
      continue;
    }
    pat->row[pat->count] = (int)(pos[i] / CGF_COLS);
    pat->col[pat->count] = (int)(pos[i] % CGF_COLS);
    pat->count++;
  }
  free(pos);
}

enum { FLAGGED, CORRECTED, WRONG, OUTCOMES };
static const char *const outcome_name[OUTCOMES] = {"flagged", "corrected", "wrong_codeword"};

static int decode(cgf_dec *dec, const cgf_pattern *pat, int reverting, cgf_dec_result *res) {
  cgf_dec_load_pattern(dec, pat);
  cgf_dec_run(dec, reverting, ITERATIONS, res);
  if (res->uncorr) return FLAGGED;
  return res->residual ? WRONG : CORRECTED;
}

static int read_case(const char *path, cgf_pattern *pat) {
  FILE *fp = fopen(path, "r");
  char line[256];
  if (!fp) return -1;
  pat->count = 0;
  while (fgets(line, sizeof(line), fp)) {
    int row;
    int col;
    if (line[0] == '#' || sscanf(line, "%d %d", &row, &col) != 2) continue;
    if (pat->count == pat->capacity) {
      pat->capacity = pat->capacity ? 2 * pat->capacity : 64;
      pat->row = realloc(pat->row, sizeof(int) * pat->capacity);
      pat->col = realloc(pat->col, sizeof(int) * pat->capacity);
      if (!pat->row || !pat->col) abort();
    }
    pat->row[pat->count] = row;
    pat->col[pat->count] = col;
    pat->count++;
  }
  fclose(fp);
  return pat->count;
}

static void usage(void) {
  fprintf(stderr,
          "usage: cgf_dead_patterns count [-s seed] [-n patterns]\n"
          "       cgf_dead_patterns show [-s seed] -k index [-b ber]\n"
          "       cgf_dead_patterns mixed [-s seed] [-n patterns] -b ber\n"
          "       cgf_dead_patterns case file[=outcome_on,outcome_off]...\n");
  exit(2);
}

int main(int argc, char **argv) {
  uint64_t seed = 1;
  int patterns = 200;
  int index = -1;
  double ber = -1.0;
  int first_file = argc;
  cgf_dec *dec;
  cgf_pattern pat;
  int i;

  if (argc < 2) usage();
  if (!strcmp(argv[1], "case")) first_file = 2;
  else
    for (i = 2; i < argc; i += 2) {
      if (i + 1 >= argc) usage();
      if (!strcmp(argv[i], "-s")) seed = strtoull(argv[i + 1], NULL, 0);
      else if (!strcmp(argv[i], "-n")) patterns = atoi(argv[i + 1]);
      else if (!strcmp(argv[i], "-k")) index = atoi(argv[i + 1]);
      else if (!strcmp(argv[i], "-b")) ber = atof(argv[i + 1]);
      else usage();
    }

  cgf_init();
  dec = cgf_dec_new();
  cgf_pattern_init(&pat);

  /* case files: outcome with reverting on and off */
  if (first_file < argc) {
    int failed = 0;
    for (i = first_file; i < argc; i++) {
      cgf_dec_result on;
      cgf_dec_result off;
      int outcome_on;
      int outcome_off;
      char path[512];
      char *expect;
      snprintf(path, sizeof(path), "%s", argv[i]);
      expect = strchr(path, '=');
      if (expect) *expect++ = 0;
      if (read_case(path, &pat) <= 0) {
        printf("FAIL: cannot read positions from %s\n", path);
        failed = 1;
        continue;
      }
      outcome_on = decode(dec, &pat, CGF_RVT_ON, &on);
      outcome_off = decode(dec, &pat, CGF_RVT_OFF, &off);
      printf("case %s errors %d: reverting on %s (flips %ld residual %ld reverts %ld vetoes %ld), "
             "reverting off %s (flips %ld residual %ld)\n",
             path, pat.count, outcome_name[outcome_on], on.flips, on.residual, on.reverts, on.vetoes,
             outcome_name[outcome_off], off.flips, off.residual);
      if (expect) {
        char seen[64];
        snprintf(seen, sizeof(seen), "%s,%s", outcome_name[outcome_on], outcome_name[outcome_off]);
        if (strcmp(seen, expect)) {
          printf("FAIL: %s ends %s, expected %s\n", path, seen, expect);
          failed = 1;
        }
      }
    }
    printf("cgf_dead_patterns case: %s\n", failed ? "FAIL" : "PASS");
    return failed;
  }

  if (!strcmp(argv[1], "show")) {
    grid gr;
    int r;
    int c;
    if (index < 0) usage();
    draw_grid(seed, index, &gr);
    grid_pattern(&gr, &pat);
    if (ber >= 0.0) {
      cgf_pattern back;
      cgf_pattern_init(&back);
      mixed_pattern(&gr, seed, index, ber, &back, &pat);
      cgf_pattern_free(&back);
      printf("# 4x4 dead pattern %d of seed %llu on seeded block %d at BER %g, written by\n", index,
             (unsigned long long)seed, index, ber);
      printf("# cgf_dead_patterns show -s %llu -k %d -b %g\n", (unsigned long long)seed, index, ber);
      printf("# Pattern rows %d %d %d %d, columns %d %d %d %d\n", gr.rows[0], gr.rows[1], gr.rows[2], gr.rows[3],
             gr.cols[0], gr.cols[1], gr.cols[2], gr.cols[3]);
      for (i = 0; i < pat.count; i++) printf("%d %d\n", pat.row[i], pat.col[i]);
      return 0;
    }
    printf("# 4x4 dead pattern %d of seed %llu, written by cgf_dead_patterns show -s %llu -k %d\n", index,
           (unsigned long long)seed, (unsigned long long)seed, index);
    printf("# Its rows %s four errors and its columns %s them\n",
           accepted_components(&pat, gr.rows, 1) ? "accept" : "reject",
           accepted_components(&pat, gr.cols, 0) ? "accept" : "reject");
    for (r = 0; r < SIDE; r++)
      for (c = 0; c < SIDE; c++) printf("%d %d\n", gr.rows[r], gr.cols[c]);
    return 0;
  }

  /* every pattern on top of background errors, seeded as block k of the threshold runs */
  if (!strcmp(argv[1], "mixed")) {
    long counts[OUTCOMES];
    long missed = 0;
    long dead_blocks = 0;
    cgf_pattern back;
    int k;

    if (ber < 0.0) usage();
    memset(counts, 0, sizeof(counts));
    cgf_pattern_init(&back);
    printf("setup seed=%llu patterns=%d iterations=%d ber=%g\n", (unsigned long long)seed, patterns, ITERATIONS,
           ber);
    for (k = 0; k < patterns; k++) {
      grid gr;
      cgf_dec_result res;
      int outcome;

      draw_grid(seed, k, &gr);
      mixed_pattern(&gr, seed, k, ber, &back, &pat);
      outcome = decode(dec, &pat, CGF_RVT_ON, &res);
      counts[outcome]++;
      if (res.dead) {
        int hp;
        dead_blocks++;
        for (hp = 1; hp <= 2 * ITERATIONS && !cgf_dec_dead(dec, hp); hp++) continue;
        printf("pattern %d errors %d: dead-pattern rule fires in %s pass %d, residual %ld\n", k, pat.count,
               hp % 2 ? "row" : "column", (hp + 1) / 2, res.residual);
      }
      if (outcome == WRONG) {
        missed++;
        printf("pattern %d errors %d: unflagged, residual %ld vetoes %ld reverts %ld\n", k, pat.count,
               res.residual, res.vetoes, res.reverts);
      }
    }
    printf("reverting on at %g: flagged %ld (%ld by the dead-pattern rule) corrected %ld wrong_codeword %ld of %d\n",
           ber, counts[FLAGGED], dead_blocks, counts[CORRECTED], counts[WRONG], patterns);
    cgf_pattern_free(&back);
    if (missed) {
      printf("cgf_dead_patterns: FAIL (%ld of %d end unflagged with an error)\n", missed, patterns);
      return 1;
    }
    printf("cgf_dead_patterns: PASS\n");
    return 0;
  }

  if (!strcmp(argv[1], "count")) {
    long counts[2][OUTCOMES];
    long stuck = 0;
    long unexplained = 0;
    int first_flagged = -1;
    int k;

    memset(counts, 0, sizeof(counts));
    printf("setup seed=%llu patterns=%d iterations=%d\n", (unsigned long long)seed, patterns, ITERATIONS);
    for (k = 0; k < patterns; k++) {
      grid gr;
      cgf_dec_result res[2];
      int outcome[2];
      int rows_accepted;
      int cols_accepted;
      int on;

      draw_grid(seed, k, &gr);
      grid_pattern(&gr, &pat);
      rows_accepted = accepted_components(&pat, gr.rows, 1);
      cols_accepted = accepted_components(&pat, gr.cols, 0);
      stuck += rows_accepted == 0 && cols_accepted == 0;
      for (on = 0; on < 2; on++) {
        outcome[on] = decode(dec, &pat, on ? CGF_RVT_ON : CGF_RVT_OFF, &res[on]);
        counts[on][outcome[on]]++;
      }
      if (first_flagged < 0 && outcome[1] == FLAGGED) first_flagged = k;

      /* Without reverting only a grid whose rows and columns both accept closes a weight-49 codeword.
         With it the load veto stops every column flip, so the rows' 4x7 at most is left. */
      if (rows_accepted && cols_accepted ? outcome[0] != WRONG || res[0].residual != 49 : outcome[0] != FLAGGED)
        unexplained++;
      if (outcome[1] != FLAGGED || res[1].residual != (rows_accepted ? 28 : 16)) unexplained++;
      if (outcome[0] != FLAGGED || outcome[1] != FLAGGED || rows_accepted || cols_accepted)
        printf("pattern %d rows %d %d %d %d columns %d %d %d %d: accepted rows %d columns %d, "
               "reverting on %s (residual %ld), off %s (residual %ld)\n",
               k, gr.rows[0], gr.rows[1], gr.rows[2], gr.rows[3], gr.cols[0], gr.cols[1], gr.cols[2], gr.cols[3],
               rows_accepted, cols_accepted, outcome_name[outcome[1]], res[1].residual, outcome_name[outcome[0]],
               res[0].residual);
    }
    printf("no component accepts its four errors: %ld of %d\n", stuck, patterns);
    for (i = 1; i >= 0; i--)
      printf("reverting %s: flagged %ld corrected %ld wrong_codeword %ld of %d\n", i ? "on" : "off",
             counts[i][FLAGGED], counts[i][CORRECTED], counts[i][WRONG], patterns);
    printf("first pattern flagged with reverting on: %d\n", first_flagged);
    printf("outcomes other than the class predicts: %ld\n", unexplained);
    if (unexplained) {
      printf("cgf_dead_patterns: FAIL (%ld outcomes unexplained)\n", unexplained);
      return 1;
    }

    /* every dead pattern must be flagged */
    if (counts[1][FLAGGED] != patterns) {
      printf("cgf_dead_patterns: FAIL (%ld of %d not flagged with reverting on)\n", patterns - counts[1][FLAGGED],
             patterns);
      return 1;
    }
    printf("cgf_dead_patterns: PASS\n");
    return 0;
  }
  usage();
  return 2;
}
