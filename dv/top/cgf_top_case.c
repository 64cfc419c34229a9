/* Reverting events of a directed case, counted from the reference decoder's per-pass state */
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"
#include "cgf_top_case.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CASE_ITERATIONS 7
#define GROUP_LANES 16
#define GROUPS ((CGF_COLS + GROUP_LANES - 1) / GROUP_LANES)
#define ENTRIES 3

static cgf_pattern positions;
static cgf_dec *dec_on;
static cgf_dec *dec_off;
static int events[CASE_KINDS];

void cgf_top_case_clear(void) { positions.count = 0; }

void cgf_top_case_add(int row, int col) {
  if (positions.count == positions.capacity) {
    positions.capacity = positions.capacity ? 2 * positions.capacity : 256;
    positions.row = (int *)realloc(positions.row, sizeof(int) * positions.capacity);
    positions.col = (int *)realloc(positions.col, sizeof(int) * positions.capacity);
    if (!positions.row || !positions.col) abort();
  }
  positions.row[positions.count] = row;
  positions.col[positions.count] = col;
  positions.count++;
}

static int has_row(const int *rows, int count, int row) {
  int e;
  for (e = 0; e < count; e++)
    if (rows[e] == row) return 1;
  return 0;
}

/* Entries of one column and pass, tentative records only when asked */
static int undo_rows(int pass, int col, int *rows) {
  int count = 0;
  int e;
  if (pass < 1 || pass > CASE_ITERATIONS) return 0;
  for (e = 0; e < ENTRIES; e++) {
    int row = cgf_dec_undo(dec_on, pass, col, e);
    if (row >= 0) rows[count++] = row;
  }
  return count;
}

static int record_rows(int pass, int col, int *rows) {
  int count = 0;
  int e;
  if (pass < 1 || pass > CASE_ITERATIONS) return 0;
  for (e = 0; e < ENTRIES; e++) {
    int row = cgf_dec_rec(dec_on, pass, col, e);
    if (row >= 0 && cgf_dec_rec_tentative(dec_on, pass, col, e) == 1) rows[count++] = row;
  }
  return count;
}

/* Corrections that column c applied in column pass k, from the column syndrome after its undos */
static int new_flip_rows(int pass, int col, int *flipped) {
  int rows[ENTRIES];
  int count = undo_rows(pass, col, rows);
  uint32_t syn = cgf_dec_snap_col(dec_on, 2 * pass - 1, col);
  int degree[ENTRIES];
  int nerr;
  int e;

  for (e = 0; e < count; e++) syn ^= cgf_syn_of_degree(CGF_COL_DEG_MAX - rows[e]);
  if (!syn || cgf_dec_snap_col(dec_on, 2 * pass, col) != 0) return 0;
  if (cgf_bch_decode(syn, cgf_col_len(col), &nerr, degree)) return 0;
  for (e = 0; e < nerr; e++) flipped[e] = CGF_COL_DEG_MAX - degree[e];
  return nerr;
}

static int new_flips(int pass, int col) {
  int flipped[ENTRIES];
  return new_flip_rows(pass, col, flipped);
}

/* Three undos and three new flips on other rows, six set bits in the column's line of the flip matrix */
static int distinct_lane(int pass, int col) {
  int undone[ENTRIES];
  int flipped[ENTRIES];
  int e;

  if (undo_rows(pass, col, undone) != ENTRIES || new_flip_rows(pass, col, flipped) != ENTRIES) return 0;
  for (e = 0; e < ENTRIES; e++)
    if (has_row(undone, ENTRIES, flipped[e])) return 0;
  return 1;
}

/* New records of pass k in a column that pass k+1 then undoes */
static int turnover(int pass, int col) {
  int old_rows[ENTRIES];
  int new_rows[ENTRIES];
  int undone[ENTRIES];
  int old_count = record_rows(pass - 1, col, old_rows);
  int new_count = record_rows(pass, col, new_rows);
  int undo_count = undo_rows(pass + 1, col, undone);
  int e;

  for (e = 0; e < new_count; e++)
    if (!has_row(old_rows, old_count, new_rows[e]) && has_row(undone, undo_count, new_rows[e])) return 1;
  return 0;
}

static void count_events(void) {
  int pass;
  int group;
  int row;
  int col;

  for (pass = 1; pass <= CASE_ITERATIONS; pass++) {
    for (row = 0; row < CGF_ROWS; row++) events[CASE_MARKS] += cgf_dec_mark(dec_on, pass, row) == 1;

    for (group = 0; group < GROUPS; group++) {
      int first = group * GROUP_LANES;
      int last = first + GROUP_LANES > CGF_COLS ? CGF_COLS : first + GROUP_LANES;
      int full = 1;
      int distinct = last - first == GROUP_LANES;
      int undos = 0;
      int records = 0;
      int turned = 0;

      for (col = first; col < last; col++) {
        int rows[ENTRIES];
        int col_undos = undo_rows(pass, col, rows);
        int col_records = record_rows(pass, col, rows);
        undos += col_undos;
        records += col_records;
        full &= col_undos == ENTRIES && new_flips(pass, col) == ENTRIES;
        distinct &= distinct_lane(pass, col);
        turned |= turnover(pass, col);
      }
      events[CASE_UNDOS] += undos;
      events[CASE_RECORDS] += records;
      events[CASE_FULL_GROUPS] += full;
      events[CASE_DISTINCT_GROUPS] += distinct;
      events[CASE_TURNOVERS] += undos > 0 && records > 0 && turned;
    }
  }
  for (col = 0; col < CGF_COLS; col++) events[CASE_LAST_VETOES] += cgf_dec_withheld(dec_on, col) == 1;
}

/* Runs the case with the given rule set and with reverting off. Returns the flag of the first run. */
int cgf_top_case_run(int reverting) {
  cgf_dec_result on;
  cgf_dec_result off;

  cgf_init();
  if (!dec_on) dec_on = cgf_dec_new();
  if (!dec_off) dec_off = cgf_dec_new();
  memset(events, 0, sizeof(events));

  cgf_dec_load_pattern(dec_on, &positions);
  cgf_dec_run(dec_on, reverting, CASE_ITERATIONS, &on);
  cgf_dec_load_pattern(dec_off, &positions);
  cgf_dec_run(dec_off, CGF_RVT_OFF, CASE_ITERATIONS, &off);

  if (reverting != CGF_RVT_OFF) count_events();
  events[CASE_FLIPS] = (int)on.flips;
  events[CASE_UNCORR] = on.uncorr;
  events[CASE_DIFFERS] =
      on.uncorr != off.uncorr || memcmp(cgf_dec_bitmap(dec_on), cgf_dec_bitmap(dec_off), CGF_ARRAY_BITS) != 0;
  return on.uncorr;
}

int cgf_top_case_events(int kind) { return kind >= 0 && kind < CASE_KINDS ? events[kind] : -1; }

#ifdef __cplusplus
}
#endif
