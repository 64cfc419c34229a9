/* Reverting events of a directed case in the reference decoder */
#ifndef CGF_TOP_CASE_H
#define CGF_TOP_CASE_H

#ifdef __cplusplus
extern "C" {
#endif

/* Event kinds of cgf_top_case_events */
#define CASE_UNDOS 0
#define CASE_RECORDS 1
#define CASE_FULL_GROUPS 2
#define CASE_TURNOVERS 3
#define CASE_LAST_VETOES 4
#define CASE_MARKS 5
#define CASE_FLIPS 6
#define CASE_UNCORR 7
#define CASE_DIFFERS 8
#define CASE_DISTINCT_GROUPS 9
#define CASE_KINDS 10

void cgf_top_case_clear(void);
void cgf_top_case_add(int row, int col);
int cgf_top_case_run(int reverting);
int cgf_top_case_events(int kind);

#ifdef __cplusplus
}
#endif

#endif
