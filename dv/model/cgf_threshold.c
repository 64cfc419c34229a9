/* Decoding threshold and block error rate on seeded blocks */
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cgf_model.h"

typedef struct {
  uint64_t seed;
  long blocks;
  int reverting;
  int iterations;
  double ber;
  long next;
  long residual;
  long residual_bits;
  long undone;
  long redone;
  long uncorr;
  long unflagged;
  long errors;
  long first_bad;
  pthread_mutex_t lock;
} job;

/* Undos of column passes 2 to iterations-1 whose row the same column flips again in the same pass */
static void count_redone(const cgf_dec *dec, int iterations, long *undone, long *redone) {
  int pass;
  int c;
  int e;
  int f;
  *undone = 0;
  *redone = 0;
  for (pass = 2; pass < iterations; pass++)
    for (c = 0; c < CGF_COLS; c++)
      for (e = 0; e < 3 && cgf_dec_undo(dec, pass, c, e) >= 0; e++) {
        (*undone)++;
        for (f = 0; f < 3; f++) *redone += cgf_dec_rec(dec, pass, c, f) == cgf_dec_undo(dec, pass, c, e);
      }
}

static void *worker(void *arg) {
  job *jb = arg;
  cgf_dec *dec = cgf_dec_new();
  cgf_pattern pat;

  cgf_pattern_init(&pat);
  for (;;) {
    long block;
    long undone;
    long redone;
    cgf_dec_result res;

    pthread_mutex_lock(&jb->lock);
    block = jb->next++;
    pthread_mutex_unlock(&jb->lock);
    if (block >= jb->blocks) break;

    cgf_pattern_block(&pat, jb->seed, block, jb->ber);
    cgf_dec_load_pattern(dec, &pat);
    cgf_dec_run(dec, jb->reverting, jb->iterations, &res);
    count_redone(dec, jb->iterations, &undone, &redone);

    pthread_mutex_lock(&jb->lock);
    jb->errors += pat.count;
    jb->undone += undone;
    jb->redone += redone;
    if (res.residual) {
      jb->residual++;
      jb->residual_bits += res.residual;
      if (jb->first_bad < 0 || block < jb->first_bad) jb->first_bad = block;
    }
    jb->uncorr += res.uncorr;
    jb->unflagged += res.residual && !res.uncorr;
    pthread_mutex_unlock(&jb->lock);
  }
  cgf_pattern_free(&pat);
  cgf_dec_free(dec);
  return NULL;
}

typedef struct {
  uint64_t seed;
  long blocks;
  int reverting;
  int iterations;
  int threads;
  double step;
} setup;

static void run_job(const setup *su, double ber, job *jb) {
  pthread_t tid[16];
  int i;

  memset(jb, 0, sizeof(*jb));
  jb->seed = su->seed;
  jb->blocks = su->blocks;
  jb->reverting = su->reverting;
  jb->iterations = su->iterations;
  jb->ber = ber;
  jb->first_bad = -1;
  pthread_mutex_init(&jb->lock, NULL);
  for (i = 0; i < su->threads; i++) pthread_create(&tid[i], NULL, worker, jb);
  for (i = 0; i < su->threads; i++) pthread_join(tid[i], NULL);
  pthread_mutex_destroy(&jb->lock);
}

static long run_point(const setup *su, long grid, long *uncorr) {
  job jb;

  run_job(su, grid * su->step, &jb);

  printf("point ber=%.5e blocks=%ld residual=%ld uncorr=%ld unflagged=%ld mean_errors=%.1f first_bad=%ld\n", jb.ber,
         jb.blocks, jb.residual, jb.uncorr, jb.unflagged, (double)jb.errors / jb.blocks, jb.first_bad);
  fflush(stdout);
  if (uncorr) *uncorr = jb.uncorr;
  return jb.residual;
}

/* Block error rate and post-decoding BER of several decoders at a list of BERs */
static int run_table(setup su, const char *bers, const char *decoders) {
  char ber_list[256];
  char *ber_text;
  char *ber_save = NULL;

  printf("%-10s %-6s %-6s %14s %16s %12s %12s %12s %12s %10s\n", "ber", "rules", "iter", "block_errors",
         "block_error_rate", "residual", "post_ber", "undone", "redone", "unflagged");
  snprintf(ber_list, sizeof(ber_list), "%s", bers);
  for (ber_text = strtok_r(ber_list, ",", &ber_save); ber_text; ber_text = strtok_r(NULL, ",", &ber_save)) {
    char dec_list[256];
    char *dec_text;
    char *dec_save = NULL;
    double ber = atof(ber_text);

    snprintf(dec_list, sizeof(dec_list), "%s", decoders);
    for (dec_text = strtok_r(dec_list, ",", &dec_save); dec_text; dec_text = strtok_r(NULL, ",", &dec_save)) {
      job jb;
      if (sscanf(dec_text, "%d:%d", &su.reverting, &su.iterations) != 2) {
        printf("FAIL: decoder %s is not rules:iterations\n", dec_text);
        return 1;
      }
      run_job(&su, ber, &jb);
      printf("%-10.3e %-6d %-6d %14ld %16.3e %12ld %12.3e %12ld %12ld %10ld\n", ber, su.reverting, su.iterations,
             jb.residual, (double)jb.residual / jb.blocks, jb.residual_bits,
             (double)jb.residual_bits / ((double)jb.blocks * CGF_CODE_BITS), jb.undone, jb.redone, jb.unflagged);
      fflush(stdout);
    }
  }
  return 0;
}

static void usage(void) {
  fprintf(stderr,
          "usage: cgf_threshold bisect|scan|point|table [-s seed] [-n blocks] [-r rules] [-i iterations]\n"
          "       [-t threads] [-g step] [-l low] [-h high] [-p grid] [-c count]\n"
          "       [-b ber,ber,...] [-d rules:iterations,...]\n");
  exit(2);
}

int main(int argc, char **argv) {
  setup su = {1, 2000, 1, 7, 4, 1e-5};
  long low = 1;
  long high = 600;
  long grid = 0;
  long count = 2;
  const char *bers = "3.8e-3,3.9e-3,4.0e-3,4.2e-3";
  const char *decoders = "5:7,0:7,0:10";
  const char *mode;
  int i;

  if (argc < 2) usage();
  mode = argv[1];
  for (i = 2; i + 1 < argc; i += 2) {
    const char *opt = argv[i];
    const char *val = argv[i + 1];
    if (!strcmp(opt, "-s")) su.seed = strtoull(val, NULL, 0);
    else if (!strcmp(opt, "-n")) su.blocks = atol(val);
    else if (!strcmp(opt, "-r")) su.reverting = atoi(val);
    else if (!strcmp(opt, "-i")) su.iterations = atoi(val);
    else if (!strcmp(opt, "-t")) su.threads = atoi(val);
    else if (!strcmp(opt, "-g")) su.step = atof(val);
    else if (!strcmp(opt, "-l")) low = atol(val);
    else if (!strcmp(opt, "-h")) high = atol(val);
    else if (!strcmp(opt, "-p")) grid = atol(val);
    else if (!strcmp(opt, "-c")) count = atol(val);
    else if (!strcmp(opt, "-b")) bers = val;
    else if (!strcmp(opt, "-d")) decoders = val;
    else usage();
  }
  if (i != argc || su.threads < 1 || su.threads > 16 || su.blocks < 1) usage();

  cgf_init();
  printf("setup seed=%llu blocks=%ld reverting=%d iterations=%d step=%.3e\n", (unsigned long long)su.seed,
         su.blocks, su.reverting, su.iterations, su.step);

  if (!strcmp(mode, "table")) return run_table(su, bers, decoders);

  if (!strcmp(mode, "point")) {
    run_point(&su, grid, NULL);
    return 0;
  }

  if (!strcmp(mode, "bisect")) {
    /* the low end must decode cleanly and the high end must not */
    if (run_point(&su, low, NULL) != 0) {
      printf("FAIL: low end of the grid already shows residual errors\n");
      return 1;
    }
    if (run_point(&su, high, NULL) == 0) {
      printf("FAIL: high end of the grid decodes cleanly\n");
      return 1;
    }
    while (high - low > 1) {
      long mid = (low + high) / 2;
      if (run_point(&su, mid, NULL) == 0) low = mid;
      else high = mid;
    }
    printf("threshold ber=%.5e grid=%ld first_failing=%.5e seed=%llu blocks=%ld reverting=%d iterations=%d\n",
           low * su.step, low, high * su.step, (unsigned long long)su.seed, su.blocks, su.reverting,
           su.iterations);
    return 0;
  }

  if (!strcmp(mode, "scan")) {
    /* lowest grid points from grid upward that show block errors */
    long found = 0;
    long g;
    for (g = grid; g <= high && found < count; g++) {
      long residual = run_point(&su, g, NULL);
      if (residual) {
        printf("measured ber=%.5e blocks=%ld block_errors=%ld\n", g * su.step, su.blocks, residual);
        found++;
      }
    }
    if (found < count) {
      printf("FAIL: only %ld grid points up to %.5e show block errors\n", found, high * su.step);
      return 1;
    }
    return 0;
  }
  usage();
  return 2;
}
