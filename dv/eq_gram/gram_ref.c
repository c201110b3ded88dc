/* Reference of the equalizer's precoding and Gram stages for the unit bench,
 * written from the equalizer specification (sections Precoding, Open-loop
 * precoder cycling and Gram accumulation) and the input rules of the
 * spatial-multiplexing section (Input formats). The precoder is formed here
 * in double precision from 3GPP TS 36.211, section 6.3.4.2, independently of
 * the table generator of the RTL. */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#define NP 4
#define NL 4

typedef double complex cplx;

static uint64_t rng_state;

static uint32_t rng(void)
{
    rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
    return (uint32_t)(rng_state >> 33);
}

static int rng_range(int low, int high)
{
    return low + (int)(rng() % (uint32_t)(high - low + 1));
}

static const double R2 = 0.70710678118654752440;

static cplx u_table(int n, int k)
{
    static const double re[16][4] = {
        {1, -1, -1, -1}, {1, 0, 1, 0}, {1, 1, -1, 1}, {1, 0, 1, 0},
        {1, -R2, 0, R2}, {1, R2, 0, -R2}, {1, R2, 0, -R2}, {1, -R2, 0, R2},
        {1, -1, 1, 1}, {1, 0, -1, 0}, {1, 1, 1, -1}, {1, 0, -1, 0},
        {1, -1, -1, 1}, {1, -1, 1, -1}, {1, 1, -1, -1}, {1, 1, 1, 1}};
    static const double im[16][4] = {
        {0, 0, 0, 0}, {0, -1, 0, 1}, {0, 0, 0, 0}, {0, 1, 0, -1},
        {0, -R2, -1, -R2}, {0, -R2, 1, -R2}, {0, R2, -1, R2}, {0, R2, 1, R2},
        {0, 0, 0, 0}, {0, -1, 0, -1}, {0, 0, 0, 0}, {0, 1, 0, 1},
        {0, 0, 0, 0}, {0, 0, 0, 0}, {0, 0, 0, 0}, {0, 0, 0, 0}};
    return re[n][k] + I * im[n][k];
}

/* column sets for two, three and four layers, digits from 1 */
static const char *column_sets[16][3] = {
    {"14", "124", "1234"}, {"12", "123", "1234"}, {"12", "123", "3214"}, {"12", "123", "3214"},
    {"14", "124", "1234"}, {"14", "124", "1234"}, {"13", "134", "1324"}, {"13", "134", "1324"},
    {"12", "124", "1234"}, {"14", "134", "1234"}, {"13", "123", "1324"}, {"13", "134", "1324"},
    {"12", "123", "1234"}, {"13", "123", "1324"}, {"13", "123", "3214"}, {"12", "123", "1234"}};

static void codebook4(int n, int layers, cplx w[NP][NL])
{
    cplx full[NP][NP];
    double norm = 0.0;
    for (int k = 0; k < NP; k++) {
        norm += creal(u_table(n, k) * conj(u_table(n, k)));
    }
    for (int r = 0; r < NP; r++) {
        for (int c = 0; c < NP; c++) {
            full[r][c] = (r == c ? 1.0 : 0.0) - 2.0 * u_table(n, r) * conj(u_table(n, c)) / norm;
        }
    }
    memset(w, 0, sizeof(cplx) * NP * NL);
    for (int l = 0; l < layers; l++) {
        int col = (layers == 1) ? 0 : column_sets[n][layers - 2][l] - '1';
        for (int r = 0; r < NP; r++) {
            w[r][l] = full[r][col] / sqrt((double)layers);
        }
    }
}

static void codebook2(int n, int layers, cplx w[NP][NL])
{
    memset(w, 0, sizeof(cplx) * NP * NL);
    if (layers == 1) {
        static const cplx second[4] = {1, -1, I, -I};
        w[0][0] = R2;
        w[1][0] = R2 * second[n];
    } else if (n == 0) {
        w[0][0] = R2;
        w[1][1] = R2;
    } else {
        w[0][0] = 0.5;
        w[0][1] = 0.5;
        w[1][0] = (n == 1) ? 0.5 : 0.5 * I;
        w[1][1] = (n == 1) ? -0.5 : -0.5 * I;
    }
}

static void precoder(int ports4, int open_loop, int layers, int pmi, int k, int d, cplx p[NP][NL])
{
    cplx w[NP][NL];
    if (!open_loop) {
        if (ports4) {
            codebook4(pmi, layers, p);
        } else {
            /* two layers: pmi n is codebook index n + 1, 3GPP TS 36.213 section 7.2.4 */
            codebook2(layers == 2 ? pmi + 1 : pmi, layers, p);
        }
        return;
    }
    if (ports4) {
        codebook4(12 + k, layers, w);
    } else {
        codebook2(0, 2, w);
    }
    /* d u */
    cplx du[NL][NL];
    for (int m = 0; m < layers; m++) {
        for (int n = 0; n < layers; n++) {
            du[m][n] = cexp(-2.0 * I * M_PI * d * m / layers) * cexp(-2.0 * I * M_PI * m * n / layers) /
                       sqrt((double)layers);
        }
    }
    memset(p, 0, sizeof(cplx) * NP * NL);
    for (int r = 0; r < NP; r++) {
        for (int n = 0; n < layers; n++) {
            for (int m = 0; m < layers; m++) {
                p[r][n] += w[r][m] * du[m][n];
            }
        }
    }
}

/* 19 fraction bits, halves up */
static int64_t round_coef(double v)
{
    return (int64_t)floor(ldexp(v, 19) + 0.5);
}

static int64_t asr(int64_t x, int s)
{
    if (s >= 63) {
        return x < 0 ? -1 : 0;
    }
    return x >> s;
}

static int64_t sat(int64_t x, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
    int64_t lo = -((int64_t)1 << (bits - 1));
    return x > hi ? hi : (x < lo ? lo : x);
}

static int leading_one(uint64_t x)
{
    int k = 0;
    for (int b = 1; b < 64; b++) {
        if ((x >> b) & 1) {
            k = b;
        }
    }
    return k;
}

/* rounding of step 1 of the input formats, then sat24 */
static int64_t reduce(int64_t x, int s)
{
    int64_t v;
    if (s > 0) {
        v = (x + ((int64_t)1 << (s - 1))) >> s;
    } else {
        v = x * ((int64_t)1 << (-s));
    }
    return sat(v, 24);
}

/*
 * One random case. cfg: ports4, open_loop, layers - 1, pmi, k, d.
 * h: [antenna][port][I, Q], y: [antenna][I, Q].
 * expect: diag[4], off I[6], off Q[6], z I[4], z Q[4], EA, EZ, nm, ns, void flags.
 */
void gram_ref_case(int seed, int na, int max_layers, int cfg[6], int h[32], int y[8], int eh[4], int ey[4],
                   int *noise, int expect[29])
{
    rng_state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(seed + 1) * 0x2545f4914f6cdd1dULL;
    rng();
    int ports4 = rng_range(0, 1);
    int open_loop = rng_range(0, 1);
    int layers;
    if (ports4) {
        layers = rng_range(open_loop ? 2 : 1, max_layers);
    } else {
        layers = open_loop ? 2 : rng_range(1, max_layers < 2 ? max_layers : 2);
    }
    int pmi = 0, k = 0, d = 0;
    if (!open_loop) {
        pmi = ports4 ? rng_range(0, 15) : (layers == 1 ? rng_range(0, 3) : rng_range(0, 1));
    } else {
        k = ports4 ? rng_range(0, 3) : 0;
        d = rng_range(0, layers - 1);
    }
    cfg[0] = ports4;
    cfg[1] = open_loop;
    cfg[2] = layers - 1;
    cfg[3] = pmi;
    cfg[4] = k;
    cfg[5] = d;

    int style = rng_range(0, 7);
    int nports = ports4 ? 4 : 2;
    for (int a = 0; a < 4; a++) {
        for (int p = 0; p < NP; p++) {
            for (int c = 0; c < 2; c++) {
                int v;
                if (a >= na || p >= nports || style == 4) {
                    v = 0;
                } else if (style == 5 && p > 0) {
                    /* the same on every port, which cancels a layer of some precoders */
                    v = h[(a * NP + 0) * 2 + c];
                } else if (style == 0) {
                    v = rng_range(0, 1) ? 131071 : -131072;
                } else if (style == 1 && a > 0) {
                    v = h[(0 * NP + p) * 2 + c];
                } else {
                    int bits = rng_range(1, 17);
                    v = rng_range(-(1 << bits), (1 << bits) - 1);
                }
                h[(a * NP + p) * 2 + c] = v;
            }
        }
        for (int c = 0; c < 2; c++) {
            y[a * 2 + c] = (a < na) ? (style == 0 ? (rng_range(0, 1) ? 131071 : -131072)
                                                   : rng_range(-131072, 131071))
                                    : 0;
        }
        eh[a] = (a < na) ? (style == 2 ? rng_range(-32, 29) : rng_range(-20, -12)) : 0;
        ey[a] = (a < na) ? (style == 2 ? rng_range(-15, 7) : rng_range(-8, -2)) : 0;
    }
    int nm = (style == 3) ? 0 : rng_range(0, 1023);
    int ne = rng_range(-32, 31);
    *noise = ((ne & 63) << 10) | nm;

    /* the table holds P/2 with P = sqrt(ports) W(i) D(i) U */
    cplx p[NP][NL];
    int64_t pi[NP][NL], pq[NP][NL];
    double half = sqrt((double)nports) / 2.0;
    precoder(ports4, open_loop, layers, pmi, k, d, p);
    for (int r = 0; r < NP; r++) {
        for (int l = 0; l < NL; l++) {
            pi[r][l] = round_coef(creal(p[r][l]) * half);
            pq[r][l] = round_coef(cimag(p[r][l]) * half);
        }
    }

    /* effective channel */
    int64_t hi_[4][NL], hq_[4][NL];
    for (int a = 0; a < na; a++) {
        for (int l = 0; l < NL; l++) {
            int64_t vi = 0, vq = 0;
            for (int r = 0; r < NP; r++) {
                int64_t xi = h[(a * NP + r) * 2], xq = h[(a * NP + r) * 2 + 1];
                vi += xi * pi[r][l] - xq * pq[r][l];
                vq += xi * pq[r][l] + xq * pi[r][l];
            }
            hi_[a][l] = sat(asr(vi + 4096, 13), 26);
            hq_[a][l] = sat(asr(vq + 4096, 13), 26);
        }
    }

    /* exact sums */
    int xe = -1000, ge = -1000;
    for (int a = 0; a < na; a++) {
        if (eh[a] + ey[a] > xe) {
            xe = eh[a] + ey[a];
        }
        if (2 * eh[a] > ge) {
            ge = 2 * eh[a];
        }
    }
    int64_t gi[NL][NL] = {{0}}, gq[NL][NL] = {{0}}, zi[NL] = {0}, zq[NL] = {0};
    for (int a = 0; a < na; a++) {
        int se = ge - 2 * eh[a], sx = xe - eh[a] - ey[a];
        for (int l = 0; l < NL; l++) {
            for (int m = 0; m <= l; m++) {
                gi[l][m] += asr(hi_[a][l] * hi_[a][m] + hq_[a][l] * hq_[a][m], se);
                gq[l][m] += asr(hi_[a][l] * hq_[a][m] - hq_[a][l] * hi_[a][m], se);
            }
            int64_t yi = y[a * 2], yq = y[a * 2 + 1];
            zi[l] += asr(hi_[a][l] * yi + hq_[a][l] * yq, sx);
            zq[l] += asr(hi_[a][l] * yq - hq_[a][l] * yi, sx);
        }
    }

    /* heff carries the exponent eh - 5, so the sums have EG = GE - 10 and EX = XE - 5 */
    int eg = ge - 10, ex = xe - 5;

    /* a layer without channel is void */
    int void_layers = 0;
    for (int l = 0; l < layers; l++) {
        if (gi[l][l] == 0) {
            void_layers |= 1 << l;
        }
    }

    /* noise on the diagonal */
    int q = ne - eg;
    int64_t s;
    if (q >= 0) {
        s = (q > 52) ? (nm ? ((int64_t)1 << 52) - 1 : 0) : (int64_t)nm << q;
        if (s > ((int64_t)1 << 52) - 1) {
            s = ((int64_t)1 << 52) - 1;
        }
    } else {
        s = (-q >= 11) ? 0 : (((int64_t)nm + ((int64_t)1 << (-q - 1))) >> -q);
    }
    for (int l = 0; l < NL; l++) {
        gi[l][l] += s;
    }

    /* inactive layers */
    for (int l = 0; l < NL; l++) {
        if (l >= layers) {
            zi[l] = zq[l] = 0;
            for (int m = 0; m <= l; m++) {
                gi[l][m] = gq[l][m] = 0;
            }
        }
    }

    /* reduction to the solver words */
    int64_t max_diag = 0;
    uint64_t or_z = 0;
    for (int l = 0; l < layers; l++) {
        if (gi[l][l] > max_diag) {
            max_diag = gi[l][l];
        }
        or_z |= (uint64_t)(zi[l] < 0 ? -zi[l] - 1 : zi[l]);
        or_z |= (uint64_t)(zq[l] < 0 ? -zq[l] - 1 : zq[l]);
    }
    int sa = leading_one((uint64_t)max_diag) - 22;
    int sz = leading_one(or_z) - 20;
    int ea = eg + sa, ez = ex + sz;
    static const int off_row[6] = {1, 2, 2, 3, 3, 3};
    static const int off_col[6] = {0, 0, 1, 0, 1, 2};
    for (int l = 0; l < NL; l++) {
        expect[l] = (int)reduce(gi[l][l], sa);
        expect[16 + l] = (int)reduce(zi[l], sz);
        expect[20 + l] = (int)reduce(zq[l], sz);
    }
    for (int e = 0; e < 6; e++) {
        expect[4 + e] = (int)reduce(gi[off_row[e]][off_col[e]], sa);
        expect[10 + e] = (int)reduce(gq[off_row[e]][off_col[e]], sa);
    }
    /* a void layer leaves with a full-scale pivot and no coupling, once the exponents are set */
    for (int l = 0; l < layers; l++) {
        if (!(void_layers >> l & 1)) {
            continue;
        }
        expect[l] = (1 << 23) - 1;
        expect[16 + l] = 0;
        expect[20 + l] = 0;
        for (int e = 0; e < 6; e++) {
            if (off_row[e] == l || off_col[e] == l) {
                expect[4 + e] = 0;
                expect[10 + e] = 0;
            }
        }
    }
    expect[24] = ea;
    expect[25] = ez;
    expect[26] = nm;
    int ns = ne - ea;
    expect[27] = ns > 127 ? 127 : (ns < -128 ? -128 : ns);
    expect[28] = void_layers;
}
