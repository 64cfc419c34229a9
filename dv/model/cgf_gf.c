/* GF(2^10) arithmetic and the t=3 BCH component codec */
#include <string.h>

#include "cgf_model.h"

#define GF_POLY 0x409u
#define GF_SIZE 1024

static int initialized;
static unsigned gf_exp_tab[2 * CGF_Q];
static int gf_log_tab[GF_SIZE];
static uint32_t syn_tab[CGF_Q];
static uint8_t gen_poly[CGF_PAR + 1];

/* Roots of z^3+z+c (all three distinct) and of w^2+w+d */
static int16_t cubic_root[GF_SIZE][3];
static int16_t quad_root[GF_SIZE];

void cgf_rs_init(void);

unsigned cgf_gf_mul(unsigned a, unsigned b) {
  if (!a || !b) return 0;
  return gf_exp_tab[gf_log_tab[a] + gf_log_tab[b]];
}

unsigned cgf_gf_div(unsigned a, unsigned b) {
  if (!a) return 0;
  return gf_exp_tab[gf_log_tab[a] + CGF_Q - gf_log_tab[b]];
}

unsigned cgf_gf_exp(int e) {
  e %= CGF_Q;
  if (e < 0) e += CGF_Q;
  return gf_exp_tab[e];
}

int cgf_gf_log(unsigned a) { return a ? gf_log_tab[a] : -1; }

uint32_t cgf_syn_of_degree(int degree) { return syn_tab[degree % CGF_Q]; }

static void poly_mul_gf2(uint8_t *acc, int *deg, const uint8_t *factor, int fdeg) {
  uint8_t out[CGF_PAR + 1];
  int i;
  int j;

  memset(out, 0, sizeof(out));
  for (i = 0; i <= *deg; i++)
    for (j = 0; j <= fdeg; j++) out[i + j] ^= acc[i] & factor[j];
  *deg += fdeg;
  memcpy(acc, out, sizeof(out));
}

/* Minimal polynomial of alpha^k over GF(2), coefficients low degree first */
static int min_poly(int k, uint8_t *poly) {
  unsigned coef[CGF_M + 1];
  int deg = 0;
  int e = k;
  int i;

  memset(coef, 0, sizeof(coef));
  coef[0] = 1;
  do {
    unsigned root = cgf_gf_exp(e);
    for (i = deg + 1; i > 0; i--) coef[i] = coef[i - 1] ^ cgf_gf_mul(coef[i], root);
    coef[0] = cgf_gf_mul(coef[0], root);
    deg++;
    e = (e * 2) % CGF_Q;
  } while (e != k);
  for (i = 0; i <= deg; i++) poly[i] = (uint8_t)coef[i];
  return deg;
}

void cgf_init(void) {
  unsigned x = 1;
  int i;
  int deg;
  uint8_t factor[CGF_M + 1];
  int8_t count[GF_SIZE];

  if (initialized) return;

  for (i = 0; i < CGF_Q; i++) {
    gf_exp_tab[i] = gf_exp_tab[i + CGF_Q] = x;
    gf_log_tab[x] = i;
    x <<= 1;
    if (x & GF_SIZE) x ^= GF_POLY;
  }
  gf_log_tab[0] = -1;
  for (i = 0; i < CGF_Q; i++)
    syn_tab[i] = cgf_gf_exp(i) | (cgf_gf_exp(3 * i) << 10) | ((uint32_t)cgf_gf_exp(5 * i) << 20);

  /* g = m1 m3 m5 */
  memset(gen_poly, 0, sizeof(gen_poly));
  gen_poly[0] = 1;
  deg = 0;
  for (i = 1; i <= 5; i += 2) {
    int fdeg = min_poly(i, factor);
    poly_mul_gf2(gen_poly, &deg, factor, fdeg);
  }

  /* root tables by exhaustive search */
  memset(count, 0, sizeof(count));
  for (i = 0; i < GF_SIZE; i++) quad_root[i] = -1;
  for (i = 0; i < GF_SIZE; i++) {
    unsigned z = (unsigned)i;
    unsigned c = cgf_gf_mul(cgf_gf_mul(z, z), z) ^ z;
    unsigned d = cgf_gf_mul(z, z) ^ z;
    if (count[c] < 3) cubic_root[c][count[c]] = (int16_t)z;
    count[c]++;
    if (d) quad_root[d] = (int16_t)z;
  }
  for (i = 0; i < GF_SIZE; i++)
    if (count[i] != 3) cubic_root[i][0] = -1;

  cgf_rs_init();
  initialized = 1;
}

const uint8_t *cgf_bch_generator(void) { return gen_poly; }

/* Parity of count information bits given highest degree first, bit j of the result at degree j */
uint32_t cgf_bch_parity(const uint8_t *bits, int count) {
  uint32_t gmask = 0;
  uint32_t rem = 0;
  int i;

  for (i = 0; i < CGF_PAR; i++) gmask |= (uint32_t)gen_poly[i] << i;
  for (i = 0; i < count; i++) {
    uint32_t fb = ((rem >> (CGF_PAR - 1)) & 1u) ^ (bits[i] & 1u);
    rem = (rem << 1) & ((1u << CGF_PAR) - 1);
    if (fb) rem ^= gmask;
  }
  return rem;
}

/* Syndrome of count bits, bits[i] at degree count-1-i */
uint32_t cgf_bch_syndrome(const uint8_t *bits, int count) {
  uint32_t syn = 0;
  int i;

  for (i = 0; i < count; i++)
    if (bits[i] & 1) syn ^= syn_tab[count - 1 - i];
  return syn;
}

int cgf_row_len(int row) { return row == 0 ? CGF_ROW_DEG_MAX - CGF_VZ : CGF_ROW_DEG_MAX; }

int cgf_col_len(int col) { return col < CGF_VZ ? CGF_COL_DEG_MAX - 1 : CGF_COL_DEG_MAX; }

static unsigned gf_sqrt(unsigned a) {
  if (!a) return 0;
  return gf_exp_tab[(gf_log_tab[a] * 512) % CGF_Q];
}

int cgf_bch_decode(uint32_t syn, int len, int *nerr, int degree[3]) {
  unsigned s1 = CGF_SYN_S1(syn);
  unsigned s3 = CGF_SYN_S3(syn);
  unsigned s5 = CGF_SYN_S5(syn);
  unsigned loc[3];
  int found = 0;
  int i;
  int j;

  *nerr = 0;
  degree[0] = degree[1] = degree[2] = 0;
  if (!syn) return 0;

  {
    unsigned s1sq = cgf_gf_mul(s1, s1);
    unsigned s1cu = cgf_gf_mul(s1sq, s1);
    unsigned det = s1cu ^ s3;

    if (!det) {
      if (!s1 || s5 != cgf_gf_mul(s1cu, s1sq)) return 1;
      loc[0] = s1;
      found = 1;
    } else {
      unsigned sigma2 = cgf_gf_div(cgf_gf_mul(s1sq, s3) ^ s5, det);
      unsigned sigma3 = det ^ cgf_gf_mul(s1, sigma2);

      if (!sigma3) {
        /* x^2 + S1 x + sigma2, with S1 and sigma2 nonzero here */
        int w0 = quad_root[cgf_gf_div(sigma2, s1sq)];
        if (w0 < 0) return 1;
        loc[0] = cgf_gf_mul(s1, (unsigned)w0);
        loc[1] = cgf_gf_mul(s1, (unsigned)w0 ^ 1u);
        found = 2;
      } else {
        /* x = y + S1 gives y^3 + p y + q */
        unsigned p = s1sq ^ sigma2;
        unsigned q = cgf_gf_mul(s1, sigma2) ^ sigma3;

        if (!p) {
          int lq;
          if (!q) return 1;
          lq = gf_log_tab[q];
          if (lq % 3) return 1;
          for (i = 0; i < 3; i++) loc[i] = gf_exp_tab[lq / 3 + 341 * i] ^ s1;
        } else {
          unsigned root_p = gf_sqrt(p);
          unsigned c = cgf_gf_div(q, cgf_gf_mul(cgf_gf_mul(root_p, root_p), root_p));
          if (cubic_root[c][0] < 0) return 1;
          for (i = 0; i < 3; i++) loc[i] = cgf_gf_mul(root_p, (unsigned)cubic_root[c][i]) ^ s1;
        }
        found = 3;
      }
    }
  }

  for (i = 0; i < found; i++) {
    degree[i] = gf_log_tab[loc[i]];
    if (degree[i] > len) {
      degree[0] = degree[1] = degree[2] = 0;
      return 1;
    }
  }
  for (i = 1; i < found; i++)
    for (j = i; j > 0 && degree[j - 1] > degree[j]; j--) {
      int t = degree[j];
      degree[j] = degree[j - 1];
      degree[j - 1] = t;
    }
  *nerr = found;
  return 0;
}
