/* Reference syndromes, decoder and weight-3 syndrome map for the cgf_bch testbench */
#include <stdlib.h>
#include <string.h>

/* Verilator builds this file as C++, and the DPI names must keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

static int ref_m;
static int ref_q;
static int ref_exp[2048];
static int ref_log[1024];

typedef struct {
    int count;
    int weight;
    int deg[3];
} ref_pattern;

static ref_pattern *ref_map;

/* The field polynomials are written here on purpose rather than taken from the RTL include. */
int bch_ref_init(int m)
{
    int poly;
    int x = 1;
    int i;

    if (m == 10)
        poly = 0x409; /* x^10+x^3+1 */
    else if (m == 5)
        poly = 0x25; /* x^5+x^2+1 */
    else
        return -1;
    ref_m = m;
    ref_q = (1 << m) - 1;
    memset(ref_log, 0, sizeof(ref_log));
    for (i = 0; i < ref_q; i++) {
        ref_exp[i] = x;
        ref_exp[i + ref_q] = x;
        ref_log[x] = i;
        x <<= 1;
        if (x >> m)
            x ^= poly;
    }
    return x == 1 ? 0 : -1;
}

static int gf_mul(int a, int b)
{
    if (a == 0 || b == 0)
        return 0;
    return ref_exp[ref_log[a] + ref_log[b]];
}

static int gf_div(int a, int b)
{
    if (a == 0)
        return 0;
    return ref_exp[ref_log[a] + ref_q - ref_log[b]];
}

static int gf_pow(int a, int e)
{
    if (a == 0)
        return 0;
    return ref_exp[(int)(((long)ref_log[a] * e) % ref_q)];
}

/* {S5, S3, S1} of a single one at degree d */
int bch_ref_syn(int d)
{
    int s1 = ref_exp[d % ref_q];
    int s3 = ref_exp[(3 * d) % ref_q];
    int s5 = ref_exp[(5 * d) % ref_q];

    return (s5 << (2 * ref_m)) | (s3 << ref_m) | s1;
}

/*
 * Peterson locator, then a search over every nonzero field element for its roots.
 * Returns 1 on failure, 0 on success and -1 if a found pattern does not give the syndrome back.
 * kind: 0 zero, 1 one error, 2 two, 3 three with S5 != S1^5, 4 three with S5 = S1^5.
 */
int bch_ref_decode(int syn, int len, int *nerr, int *d0, int *d1, int *d2, int *kind)
{
    int mask = ref_q;
    int s1 = syn & mask;
    int s3 = (syn >> ref_m) & mask;
    int s5 = (syn >> (2 * ref_m)) & mask;
    int deg[3] = {0, 0, 0};
    int v;
    int i;
    int check;

    *nerr = 0;
    *d0 = 0;
    *d1 = 0;
    *d2 = 0;
    *kind = 0;
    if (syn == 0)
        return 0;

    int d = gf_mul(gf_mul(s1, s1), s1) ^ s3;
    if (d == 0) {
        if (s1 == 0 || s5 != gf_pow(s1, 5))
            return 1;
        v = 1;
        deg[0] = ref_log[s1];
    } else {
        int n = gf_mul(gf_mul(s1, s1), s3) ^ s5;
        int sigma2 = gf_div(n, d);
        int sigma3 = d ^ gf_mul(s1, sigma2);
        int found = 0;
        int j;

        v = sigma3 ? 3 : 2;
        for (j = 0; j < ref_q; j++) {
            int x = ref_exp[j];
            int val = gf_mul(gf_mul(x, x), x) ^ gf_mul(s1, gf_mul(x, x)) ^ gf_mul(sigma2, x) ^ sigma3;

            if (val == 0) {
                if (found < 3)
                    deg[found] = j;
                found++;
            }
        }
        if (found != v)
            return 1;
    }
    for (i = 0; i < v; i++)
        if (deg[i] > len)
            return 1;

    check = 0;
    for (i = 0; i < v; i++)
        check ^= bch_ref_syn(deg[i]);
    if (check != syn)
        return -1;

    *nerr = v;
    *d0 = deg[0];
    *d1 = v > 1 ? deg[1] : 0;
    *d2 = v > 2 ? deg[2] : 0;
    *kind = (v == 3 && s5 == gf_pow(s1, 5)) ? 4 : v;
    return 0;
}

static void map_add(int syn, int weight, int a, int b, int c)
{
    ref_pattern *p = &ref_map[syn];

    p->count++;
    p->weight = weight;
    p->deg[0] = a;
    p->deg[1] = b;
    p->deg[2] = c;
}

/* Every pattern of weight 0 to 3 over the full length. Returns the number of syndrome collisions. */
int bch_ref_map_build(void)
{
    int size;
    int a, b, c;
    int collisions = 0;
    int i;

    if (ref_m > 8)
        return -1;
    size = 1 << (3 * ref_m);
    free(ref_map);
    ref_map = (ref_pattern *)calloc(size, sizeof(ref_pattern));
    if (!ref_map)
        return -1;
    map_add(0, 0, 0, 0, 0);
    for (a = 0; a < ref_q; a++) {
        map_add(bch_ref_syn(a), 1, a, 0, 0);
        for (b = a + 1; b < ref_q; b++) {
            map_add(bch_ref_syn(a) ^ bch_ref_syn(b), 2, a, b, 0);
            for (c = b + 1; c < ref_q; c++)
                map_add(bch_ref_syn(a) ^ bch_ref_syn(b) ^ bch_ref_syn(c), 3, a, b, c);
        }
    }
    for (i = 0; i < size; i++)
        if (ref_map[i].count > 1)
            collisions++;
    return collisions;
}

/* Returns 1 and the pattern when syn belongs to a pattern of weight 0 to 3, else 0 */
int bch_ref_map_lookup(int syn, int *weight, int *d0, int *d1, int *d2)
{
    ref_pattern *p = &ref_map[syn];

    *weight = p->weight;
    *d0 = p->deg[0];
    *d1 = p->deg[1];
    *d2 = p->deg[2];
    return p->count > 0;
}

#ifdef __cplusplus
}
#endif
