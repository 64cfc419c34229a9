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
  long uncorr;
  long errors;
  long first_bad;
  pthread_mutex_t lock;
} job;

static void *worker(void *arg) {
  job *jb = arg;
  cgf_dec *dec = cgf_dec_new();
  cgf_pattern pat;

  cgf_pattern_init(&pat);
  for (;;) {
    long block;
    cgf_dec_result res;

    pthread_mutex_lock(&jb->lock);
    block = jb->next++;
    pthread_mutex_unlock(&jb->lock);
    if (block >= jb->blocks) break;

    cgf_pattern_block(&pat, jb->seed, block, jb->ber);
    cgf_dec_load_pattern(dec, &pat);
    cgf_dec_run(dec, jb->reverting, jb->iterations, &res);

    pthread_mutex_lock(&jb->lock);
    jb->errors += pat.count;
    if (res.residual) {
      jb->residual++;
      if (jb->first_bad < 0 || block < jb->first_bad) jb->first_bad = block;
    }
    jb->uncorr += res.uncorr;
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

static long run_point(const setup *su, long grid, long *uncorr) {
  pthread_t tid[16];
  job jb;
  int i;

  memset(&jb, 0, sizeof(jb));
  jb.seed = su->seed;
  jb.blocks = su->blocks;
  jb.reverting = su->reverting;
  jb.iterations = su->iterations;
  jb.ber = grid * su->step;
  jb.first_bad = -1;
  pthread_mutex_init(&jb.lock, NULL);
  for (i = 0; i < su->threads; i++) pthread_create(&tid[i], NULL, worker, &jb);
  for (i = 0; i < su->threads; i++) pthread_join(tid[i], NULL);
  pthread_mutex_destroy(&jb.lock);

  printf("point ber=%.5e blocks=%ld residual=%ld uncorr=%ld mean_errors=%.1f first_bad=%ld\n", jb.ber,
         jb.blocks, jb.residual, jb.uncorr, (double)jb.errors / jb.blocks, jb.first_bad);
  fflush(stdout);
  if (uncorr) *uncorr = jb.uncorr;
  return jb.residual;
}

static void usage(void) {
  fprintf(stderr,
          "usage: cgf_threshold bisect|scan|point [-s seed] [-n blocks] [-r 0|1] [-i iterations]\n"
          "       [-t threads] [-g step] [-l low] [-h high] [-p grid] [-c count]\n");
  exit(2);
}

int main(int argc, char **argv) {
  setup su = {1, 2000, 1, 7, 4, 1e-5};
  long low = 1;
  long high = 600;
  long grid = 0;
  long count = 2;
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
    else usage();
  }
  if (i != argc || su.threads < 1 || su.threads > 16 || su.blocks < 1) usage();

  cgf_init();
  printf("setup seed=%llu blocks=%ld reverting=%d iterations=%d step=%.3e\n", (unsigned long long)su.seed,
         su.blocks, su.reverting, su.iterations, su.step);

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
