/* Bit-serial product encoder and code checks for the transmit tests */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "cgf_enc_ref.h"

static int er_exp[2 * ER_Q];
static int er_log[ER_Q + 1];
static uint32_t er_gen; /* g(x) without the x^30 term */
static int er_ready;

/* Minimal polynomial of alpha^b over GF(2), as a bit mask */
static uint64_t er_minpoly(int b)
{
    int coef[ER_M + 1];
    int deg = 0;
    int e = b;
    memset(coef, 0, sizeof(coef));
    coef[0] = 1;
    do {
        int a = er_exp[e];
        for (int i = deg + 1; i >= 1; i--) {
            int t = coef[i - 1];
            int p = coef[i] ? er_exp[er_log[coef[i]] + er_log[a]] : 0;
            coef[i] = t ^ p;
        }
        coef[0] = coef[0] ? er_exp[er_log[coef[0]] + er_log[a]] : 0;
        deg++;
        e = (2 * e) % ER_Q;
    } while (e != b);
    uint64_t mask = 0;
    for (int i = 0; i <= deg; i++) {
        if (coef[i] > 1) {
            fprintf(stderr, "enc_ref: minimal polynomial not binary\n");
            exit(2);
        }
        if (coef[i]) mask |= 1ull << i;
    }
    return mask;
}

static uint64_t er_clmul(uint64_t a, uint64_t b)
{
    uint64_t r = 0;
    for (int i = 0; i < 64; i++)
        if ((b >> i) & 1) r ^= a << i;
    return r;
}

void er_setup(void)
{
    if (er_ready) return;
    int v = 1;
    for (int i = 0; i < ER_Q; i++) {
        er_exp[i] = er_exp[i + ER_Q] = v;
        er_log[v] = i;
        v <<= 1;
        if (v & (1 << ER_M)) v ^= 0x409;
    }
    uint64_t g = er_clmul(er_clmul(er_minpoly(1), er_minpoly(3)), er_minpoly(5));
    if ((g >> ER_PAR) != 1) {
        fprintf(stderr, "enc_ref: generator degree wrong\n");
        exit(2);
    }
    er_gen = (uint32_t)(g & ((1u << ER_PAR) - 1));
    er_ready = 1;
}

static uint8_t *er_array(void)
{
    static uint8_t *arr;
    if (!arr) arr = (uint8_t *)malloc(ER_ROWS * ER_COLS);
    return arr;
}

#define AR(a, r, c) ((a)[(r) * ER_COLS + (c)])

static void er_place_info(uint8_t *arr, const uint8_t *info)
{
    memset(arr, 0, ER_ROWS * ER_COLS);
    for (int q = 0; q < ER_INFO_BITS; q++) {
        int p = q + ER_VZ;
        AR(arr, p / ER_ICOLS, p % ER_ICOLS) = info[q];
    }
}

static uint32_t er_lfsr(uint32_t rem, int bit)
{
    int fb = ((rem >> (ER_PAR - 1)) & 1) ^ bit;
    rem = (rem << 1) & ((1u << ER_PAR) - 1);
    return fb ? rem ^ er_gen : rem;
}

void er_encode(const uint8_t *info, uint8_t *stream)
{
    uint8_t *arr = er_array();
    er_setup();
    er_place_info(arr, info);
    for (int r = 0; r < ER_IROWS; r++) {
        uint32_t rem = 0;
        for (int c = 0; c < ER_ICOLS; c++) rem = er_lfsr(rem, AR(arr, r, c));
        for (int p = 0; p < ER_PAR; p++) AR(arr, r, ER_ICOLS + p) = (rem >> (ER_PAR - 1 - p)) & 1;
    }
    for (int c = 0; c < ER_COLS; c++) {
        uint32_t rem = 0;
        for (int r = 0; r < ER_IROWS; r++) rem = er_lfsr(rem, AR(arr, r, c));
        for (int p = 0; p < ER_PAR; p++) AR(arr, ER_IROWS + p, c) = (rem >> (ER_PAR - 1 - p)) & 1;
    }
    int s = 0;
    memset(stream, 0, ER_STREAM_BITS);
    for (int r = 0; r < ER_IROWS; r++)
        for (int p = 0; p < ER_PAR; p++) stream[s++] = AR(arr, r, ER_ICOLS + p);
    for (int c = 0; c < ER_COLS; c++)
        for (int p = 0; p < ER_PAR; p++) stream[s++] = AR(arr, ER_IROWS + p, c);
}

/* Horner over one component: bits[0] has the highest degree */
static int er_syndromes_zero(const uint8_t *arr, int start, int step, int len)
{
    for (int j = 1; j <= 5; j += 2) {
        int s = 0;
        for (int i = 0; i < len; i++) {
            if (s) s = er_exp[(er_log[s] + j) % ER_Q];
            s ^= arr[start + i * step];
        }
        if (s) return 0;
    }
    return 1;
}

/* Every row and column of the array built from info and stream must be a codeword */
int er_check_code(const uint8_t *info, const uint8_t *stream, int verbose)
{
    uint8_t *arr = er_array();
    int errors = 0;
    int s = 0;
    er_setup();
    er_place_info(arr, info);
    for (int r = 0; r < ER_IROWS; r++)
        for (int p = 0; p < ER_PAR; p++) AR(arr, r, ER_ICOLS + p) = stream[s++];
    for (int c = 0; c < ER_COLS; c++)
        for (int p = 0; p < ER_PAR; p++) AR(arr, ER_IROWS + p, c) = stream[s++];
    for (; s < ER_STREAM_BITS; s++)
        if (stream[s]) {
            if (verbose && errors < 5) printf("enc_ref: reserved stream bit %d set\n", s);
            errors++;
        }
    for (int r = 0; r < ER_ROWS; r++)
        if (!er_syndromes_zero(arr, r * ER_COLS, 1, ER_COLS)) {
            if (verbose && errors < 5) printf("enc_ref: row %d is not a codeword\n", r);
            errors++;
        }
    for (int c = 0; c < ER_COLS; c++)
        if (!er_syndromes_zero(arr, c, ER_COLS, ER_ROWS)) {
            if (verbose && errors < 5) printf("enc_ref: column %d is not a codeword\n", c);
            errors++;
        }
    return errors;
}

/* DPI side of the encoder test: blocks are kept by block number mod 4 */
#ifdef __cplusplus
extern "C" {
#endif
#define ER_KEEP 4
static uint8_t *er_info[ER_KEEP];
static uint8_t *er_dut[ER_KEEP];

static void er_unpack(const svBitVecVal *w, uint8_t *bits)
{
    for (int j = 0; j < ER_WORD; j++) {
        int k = ER_WORD - 1 - j;
        bits[j] = (w[k / 32] >> (k % 32)) & 1;
    }
}

void enc_ref_init(void)
{
    er_setup();
    for (int i = 0; i < ER_KEEP; i++) {
        if (!er_info[i]) er_info[i] = (uint8_t *)malloc(ER_INFO_BITS);
        if (!er_dut[i]) er_dut[i] = (uint8_t *)malloc(ER_STREAM_BITS);
    }
}

void enc_ref_info(int blk, int index, const svBitVecVal *data)
{
    er_unpack(data, er_info[blk % ER_KEEP] + index * ER_WORD);
}

void enc_ref_par(int blk, int k, const svBitVecVal *data)
{
    er_unpack(data, er_dut[blk % ER_KEEP] + k * ER_WORD);
}

/* Compare the ring contents of a block with the serial encoder, then check the code itself */
int enc_ref_check(int blk)
{
    static uint8_t ref[ER_STREAM_BITS];
    const uint8_t *info = er_info[blk % ER_KEEP];
    const uint8_t *dut = er_dut[blk % ER_KEEP];
    int errors = 0;
    er_encode(info, ref);
    for (int s = 0; s < ER_STREAM_BITS; s++)
        if (ref[s] != dut[s]) {
            if (errors < 5) printf("enc_ref: block %d stream bit %d expected %d seen %d\n", blk, s, ref[s], dut[s]);
            errors++;
        }
    errors += er_check_code(info, dut, 1);
    return errors;
}

/* The checks above must be able to fail: a serial codeword passes, one flipped bit does not */
int enc_ref_selftest(int seed)
{
    uint8_t *info = (uint8_t *)malloc(ER_INFO_BITS);
    uint8_t *stream = (uint8_t *)malloc(ER_STREAM_BITS);
    int bad = 0;
    srand(seed);
    for (int q = 0; q < ER_INFO_BITS; q++) info[q] = rand() & 1;
    er_encode(info, stream);
    if (er_check_code(info, stream, 0) != 0) bad++;
    int s = rand() % ER_CODE_PAR_BITS;
    stream[s] ^= 1;
    if (er_check_code(info, stream, 0) == 0) bad++;
    stream[s] ^= 1;
    int q = rand() % ER_INFO_BITS;
    info[q] ^= 1;
    if (er_check_code(info, stream, 0) == 0) bad++;
    info[q] ^= 1;
    stream[ER_STREAM_BITS - 1] = 1;
    if (er_check_code(info, stream, 0) == 0) bad++;
    free(info);
    free(stream);
    return bad;
}

#ifdef __cplusplus
}
#endif
