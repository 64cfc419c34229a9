/* G.709 RS(255,239) over GF(256), 16-way byte interleaved per frame row */
#include <string.h>

#include "cgf_model.h"

#define RS_POLY 0x11du
#define RS_NSYM (CGF_RS_N - CGF_RS_K)

static uint8_t rs_exp[512];
static int rs_log[256];
static uint8_t rs_gen[RS_NSYM + 1];

static uint8_t rs_mul(uint8_t a, uint8_t b) {
  if (!a || !b) return 0;
  return rs_exp[rs_log[a] + rs_log[b]];
}

static uint8_t rs_div(uint8_t a, uint8_t b) {
  if (!a) return 0;
  return rs_exp[rs_log[a] + 255 - rs_log[b]];
}

void cgf_rs_init(void) {
  unsigned x = 1;
  int i;
  int j;

  for (i = 0; i < 255; i++) {
    rs_exp[i] = rs_exp[i + 255] = (uint8_t)x;
    rs_log[x] = i;
    x <<= 1;
    if (x & 0x100) x ^= RS_POLY;
  }
  rs_log[0] = -1;

  /* generator prod (x - alpha^i), i = 0..15, coefficients low degree first */
  memset(rs_gen, 0, sizeof(rs_gen));
  rs_gen[0] = 1;
  for (i = 0; i < RS_NSYM; i++) {
    for (j = i + 1; j > 0; j--) rs_gen[j] = rs_gen[j - 1] ^ rs_mul(rs_gen[j], rs_exp[i]);
    rs_gen[0] = rs_mul(rs_gen[0], rs_exp[i]);
  }
}

/* Codeword byte 0 is the coefficient of x^254 */
void cgf_rs_encode(const uint8_t *msg, uint8_t *codeword) {
  uint8_t rem[RS_NSYM];
  int i;
  int j;

  cgf_init();
  memset(rem, 0, sizeof(rem));
  for (i = 0; i < CGF_RS_K; i++) {
    uint8_t fb = msg[i] ^ rem[RS_NSYM - 1];
    for (j = RS_NSYM - 1; j > 0; j--) rem[j] = rem[j - 1] ^ rs_mul(fb, rs_gen[j]);
    rem[0] = rs_mul(fb, rs_gen[0]);
  }
  memmove(codeword, msg, CGF_RS_K);
  for (j = 0; j < RS_NSYM; j++) codeword[CGF_RS_K + j] = rem[RS_NSYM - 1 - j];
}

/* Berlekamp-Massey, Chien search and Forney; returns -1 when uncorrectable */
int cgf_rs_decode(uint8_t *codeword, int *corrected) {
  uint8_t syn[RS_NSYM];
  uint8_t lambda[RS_NSYM + 1];
  uint8_t prev[RS_NSYM + 1];
  uint8_t temp[RS_NSYM + 1];
  uint8_t omega[RS_NSYM];
  int pos[CGF_RS_T];
  uint8_t mag[CGF_RS_T];
  int nonzero = 0;
  int len = 0;
  int shift = 1;
  uint8_t last_disc = 1;
  int found = 0;
  int i;
  int j;
  int k;

  cgf_init();
  *corrected = 0;
  for (j = 0; j < RS_NSYM; j++) {
    uint8_t s = 0;
    for (i = 0; i < CGF_RS_N; i++) s = rs_mul(s, rs_exp[j]) ^ codeword[i];
    syn[j] = s;
    nonzero |= s;
  }
  if (!nonzero) return 0;

  memset(lambda, 0, sizeof(lambda));
  memset(prev, 0, sizeof(prev));
  lambda[0] = prev[0] = 1;
  for (k = 0; k < RS_NSYM; k++) {
    uint8_t disc = syn[k];
    for (i = 1; i <= len; i++) disc ^= rs_mul(lambda[i], syn[k - i]);
    if (!disc) {
      shift++;
      continue;
    }
    memcpy(temp, lambda, sizeof(temp));
    for (i = 0; i + shift <= RS_NSYM; i++) lambda[i + shift] ^= rs_mul(rs_div(disc, last_disc), prev[i]);
    if (2 * len <= k) {
      len = k + 1 - len;
      memcpy(prev, temp, sizeof(prev));
      last_disc = disc;
      shift = 1;
    } else {
      shift++;
    }
  }
  if (len > CGF_RS_T) return -1;
  for (i = len + 1; i <= RS_NSYM; i++)
    if (lambda[i]) return -1;

  /* error at degree d when lambda(alpha^-d) = 0 */
  for (i = 0; i < CGF_RS_N; i++) {
    uint8_t x_inv = rs_exp[(255 - i) % 255];
    uint8_t v = 0;
    for (j = len; j >= 0; j--) v = rs_mul(v, x_inv) ^ lambda[j];
    if (!v) {
      if (found == CGF_RS_T) return -1;
      pos[found++] = i;
    }
  }
  if (found != len) return -1;

  for (i = 0; i < RS_NSYM; i++) {
    omega[i] = 0;
    for (j = 0; j <= i && j <= len; j++) omega[i] ^= rs_mul(lambda[j], syn[i - j]);
  }
  for (k = 0; k < found; k++) {
    uint8_t x = rs_exp[pos[k]];
    uint8_t x_inv = rs_exp[(255 - pos[k]) % 255];
    uint8_t num = 0;
    uint8_t den = 0;
    for (j = RS_NSYM - 1; j >= 0; j--) num = rs_mul(num, x_inv) ^ omega[j];
    /* formal derivative keeps the odd terms */
    for (j = 1; j <= len; j += 2) den ^= rs_mul(lambda[j], rs_exp[(rs_log[x_inv] * (j - 1)) % 255]);
    if (!den) return -1;
    mag[k] = rs_mul(x, rs_div(num, den));
    if (!mag[k]) return -1;
  }
  for (k = 0; k < found; k++) codeword[CGF_RS_N - 1 - pos[k]] ^= mag[k];
  *corrected = found;
  return found;
}

void cgf_rs_encode_frow(uint8_t *frow) {
  uint8_t msg[CGF_RS_K];
  uint8_t cw[CGF_RS_N];
  int way;
  int i;

  for (way = 0; way < CGF_RS_WAYS; way++) {
    for (i = 0; i < CGF_RS_K; i++) msg[i] = frow[way + CGF_RS_WAYS * i];
    cgf_rs_encode(msg, cw);
    for (i = CGF_RS_K; i < CGF_RS_N; i++) frow[way + CGF_RS_WAYS * i] = cw[i];
  }
}

/* Returns the number of uncorrectable codewords in the frame row */
int cgf_rs_decode_frow(uint8_t *frow, int *corrected, int *uncorr) {
  uint8_t cw[CGF_RS_N];
  int way;
  int i;
  int bad = 0;

  for (way = 0; way < CGF_RS_WAYS; way++) {
    int count;
    for (i = 0; i < CGF_RS_N; i++) cw[i] = frow[way + CGF_RS_WAYS * i];
    uncorr[way] = cgf_rs_decode(cw, &count) < 0;
    corrected[way] = uncorr[way] ? 0 : count;
    bad += uncorr[way];
    if (!uncorr[way])
      for (i = 0; i < CGF_RS_N; i++) frow[way + CGF_RS_WAYS * i] = cw[i];
  }
  return bad;
}
