#include <math.h>

#include "mqr_model.h"

/* double-precision reference */

typedef struct {
    double re, im;
} cplx;

static cplx mk(double re, double im)
{
    cplx r;

    r.re = re;
    r.im = im;
    return r;
}

static cplx cmul(cplx a, cplx b)
{
    cplx r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};

    return r;
}

/* conj(a) * b */
static cplx cmulc(cplx a, cplx b)
{
    cplx r = {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re};

    return r;
}

static cplx cexpj(double angle)
{
    cplx r = {cos(angle), sin(angle)};

    return r;
}

/* 3GPP TS 36.211, table 6.3.4.2.3-2: u_n, and the columns of W_n per layer count */
static const signed char u_table[16][4][2] = {
    {{2, 0}, {-2, 0}, {-2, 0}, {-2, 0}},   {{2, 0}, {0, -2}, {2, 0}, {0, 2}},
    {{2, 0}, {2, 0}, {-2, 0}, {2, 0}},     {{2, 0}, {0, 2}, {2, 0}, {0, -2}},
    {{2, 0}, {-1, -1}, {0, -2}, {1, -1}},  {{2, 0}, {1, -1}, {0, 2}, {-1, -1}},
    {{2, 0}, {1, 1}, {0, -2}, {-1, 1}},    {{2, 0}, {-1, 1}, {0, 2}, {1, 1}},
    {{2, 0}, {-2, 0}, {2, 0}, {2, 0}},     {{2, 0}, {0, -2}, {-2, 0}, {0, -2}},
    {{2, 0}, {2, 0}, {2, 0}, {-2, 0}},     {{2, 0}, {0, 2}, {-2, 0}, {0, 2}},
    {{2, 0}, {-2, 0}, {-2, 0}, {2, 0}},    {{2, 0}, {-2, 0}, {2, 0}, {-2, 0}},
    {{2, 0}, {2, 0}, {-2, 0}, {-2, 0}},    {{2, 0}, {2, 0}, {2, 0}, {2, 0}},
};

static const char *const column_table[16][4] = {
    {"1", "14", "124", "1234"}, {"1", "12", "123", "1234"}, {"1", "12", "123", "3214"},
    {"1", "12", "123", "3214"}, {"1", "14", "124", "1234"}, {"1", "14", "124", "1234"},
    {"1", "13", "134", "1324"}, {"1", "13", "134", "1324"}, {"1", "12", "124", "1234"},
    {"1", "14", "134", "1234"}, {"1", "13", "123", "1324"}, {"1", "13", "134", "1324"},
    {"1", "12", "123", "1234"}, {"1", "13", "123", "1324"}, {"1", "13", "123", "3214"},
    {"1", "12", "123", "1234"},
};

/* (re + j im) / 2, except that an entry with |re| = |im| = 1 is (re + j im) / sqrt(2) */
static cplx u_entry(int n, int p)
{
    int re = u_table[n][p][0], im = u_table[n][p][1];
    cplx r;

    if ((re == 1 || re == -1) && (im == 1 || im == -1)) {
        r.re = re / sqrt(2.0);
        r.im = im / sqrt(2.0);
    } else {
        r.re = re / 2.0;
        r.im = im / 2.0;
    }
    return r;
}

static void codebook4(int n, int layers, cplx w[4][4])
{
    const char *columns = column_table[n][layers - 1];
    double scale = 1.0 / sqrt((double)layers);
    int p, l;

    for (l = 0; l < layers; l++) {
        int c = columns[l] - '1';

        for (p = 0; p < 4; p++) {
            /* I - 2 u u^H / (u^H u), with u^H u = 4 */
            cplx uu = cmul(u_entry(n, p), mk(u_entry(n, c).re, -u_entry(n, c).im));

            w[p][l].re = ((p == c ? 1.0 : 0.0) - 0.5 * uu.re) * scale;
            w[p][l].im = -0.5 * uu.im * scale;
        }
    }
}

/* 3GPP TS 36.211, table 6.3.4.2.3-1 */
static void codebook2(int n, int layers, cplx w[4][4])
{
    double h = 1.0 / sqrt(2.0);

    if (layers == 1) {
        static const double second[4][2] = {{1, 0}, {-1, 0}, {0, 1}, {0, -1}};

        w[0][0] = mk(h, 0.0);
        w[1][0] = mk(h * second[n & 3][0], h * second[n & 3][1]);
    } else if (n == 0) {
        w[0][0] = mk(h, 0.0);
        w[1][1] = mk(h, 0.0);
    } else if (n == 1) {
        w[0][0] = w[0][1] = w[1][0] = mk(0.5, 0.0);
        w[1][1] = mk(-0.5, 0.0);
    } else {
        w[0][0] = w[0][1] = mk(0.5, 0.0);
        w[1][0] = mk(0.0, 0.5);
        w[1][1] = mk(0.0, -0.5);
    }
}

/*
 * precoder of one RE, w_re[p * 4 + l]; pmi is the codebook index, index the RE's
 * place in the subframe (large-delay CDD, 3GPP TS 36.211, section 6.3.4.2.2)
 */
void mqr_model_mmse_ref_precoder(int scheme, int ports, int layers, int pmi, int index, double *w_re,
                                 double *w_im)
{
    cplx w[4][4], out[4][4];
    int p, l, k;

    for (p = 0; p < 4; p++)
        for (l = 0; l < 4; l++)
            w[p][l] = out[p][l] = mk(0.0, 0.0);

    if (scheme == MQR_SCHEME_OLSM) {
        cplx du[4][4];

        if (ports == 2)
            codebook2(0, 2, w);
        else
            codebook4(12 + (index / layers) % 4, layers, w);
        /* D(i) U, with U[m][n] = exp(-j 2 pi m n / v) / sqrt(v), D[k][k] = exp(-j 2 pi k i / v) */
        for (k = 0; k < layers; k++)
            for (l = 0; l < layers; l++) {
                cplx d = cexpj(-2.0 * M_PI * (double)((k * (index % layers)) % layers) / layers);
                cplx u = cexpj(-2.0 * M_PI * (double)((k * l) % layers) / layers);

                du[k][l] = cmul(d, u);
                du[k][l].re /= sqrt((double)layers);
                du[k][l].im /= sqrt((double)layers);
            }
        for (p = 0; p < ports; p++)
            for (l = 0; l < layers; l++)
                for (k = 0; k < layers; k++) {
                    cplx t = cmul(w[p][k], du[k][l]);

                    out[p][l].re += t.re;
                    out[p][l].im += t.im;
                }
    } else {
        if (ports == 2)
            codebook2(pmi, layers, out);
        else
            codebook4(pmi & 15, layers, out);
    }
    for (p = 0; p < 4; p++)
        for (l = 0; l < 4; l++) {
            w_re[p * 4 + l] = out[p][l].re;
            w_im[p * 4 + l] = out[p][l].im;
        }
}

/*
 * unbiased MMSE of one RE in double precision: h[a * 4 + p], w[p * 4 + l], noise variance
 * sigma2 on the scale of h times a unit-power symbol; returns -1 when the Gram matrix
 * is singular (sigma2 of 0 and a rank-deficient channel), with outputs zero
 */
int mqr_model_mmse_ref(int num_antennas, int ports, int layers, const double *h_re,
                       const double *h_im, const double *w_re, const double *w_im,
                       const double *y_re, const double *y_im, double sigma2, double *x_re,
                       double *x_im, double *sinr)
{
    cplx heff[MQR_MODEL_ANTENNAS][4], a[4][4], lower[4][4], inverse[4][4], z[4];
    int r, i, j, k, l;

    for (l = 0; l < 4; l++)
        x_re[l] = x_im[l] = sinr[l] = 0.0;

    for (r = 0; r < num_antennas; r++)
        for (l = 0; l < layers; l++) {
            heff[r][l] = mk(0.0, 0.0);
            for (k = 0; k < ports; k++) {
                cplx t = cmul(mk(h_re[r * 4 + k], h_im[r * 4 + k]),
                              mk(w_re[k * 4 + l], w_im[k * 4 + l]));

                heff[r][l].re += t.re;
                heff[r][l].im += t.im;
            }
        }

    /* gram matrix with the noise on its diagonal, and the matched filter */
    for (i = 0; i < layers; i++) {
        z[i] = mk(0.0, 0.0);
        for (r = 0; r < num_antennas; r++) {
            cplx t = cmulc(heff[r][i], mk(y_re[r], y_im[r]));

            z[i].re += t.re;
            z[i].im += t.im;
        }
        for (j = 0; j < layers; j++) {
            a[i][j] = mk(i == j ? sigma2 : 0.0, 0.0);
            for (r = 0; r < num_antennas; r++) {
                cplx t = cmulc(heff[r][i], heff[r][j]);

                a[i][j].re += t.re;
                a[i][j].im += t.im;
            }
        }
    }

    /* cholesky, a = L L^H */
    for (j = 0; j < layers; j++) {
        double d = a[j][j].re;

        for (k = 0; k < j; k++)
            d -= lower[j][k].re * lower[j][k].re + lower[j][k].im * lower[j][k].im;
        if (!(d > 1e-12 * (a[j][j].re > 0.0 ? a[j][j].re : 1.0)))
            return -1;
        lower[j][j] = mk(sqrt(d), 0.0);
        for (i = j + 1; i < layers; i++) {
            cplx s = a[i][j];

            for (k = 0; k < j; k++) {
                cplx t = cmul(lower[i][k], mk(lower[j][k].re, -lower[j][k].im));

                s.re -= t.re;
                s.im -= t.im;
            }
            lower[i][j] = mk(s.re / lower[j][j].re, s.im / lower[j][j].re);
        }
        for (i = 0; i < j; i++)
            lower[i][j] = mk(0.0, 0.0);
    }

    /* inverse column by column: L v = e_c, then L^H x = v */
    for (k = 0; k < layers; k++) {
        cplx v[4];

        for (i = 0; i < layers; i++) {
            cplx s = {i == k ? 1.0 : 0.0, 0.0};

            for (j = 0; j < i; j++) {
                cplx t = cmul(lower[i][j], v[j]);

                s.re -= t.re;
                s.im -= t.im;
            }
            v[i] = mk(s.re / lower[i][i].re, s.im / lower[i][i].re);
        }
        for (i = layers - 1; i >= 0; i--) {
            cplx s = v[i];

            for (j = i + 1; j < layers; j++) {
                cplx t = cmulc(lower[j][i], inverse[j][k]);

                s.re -= t.re;
                s.im -= t.im;
            }
            inverse[i][k] = mk(s.re / lower[i][i].re, s.im / lower[i][i].re);
        }
    }

    for (l = 0; l < layers; l++) {
        cplx xt = {0.0, 0.0};
        double diagonal = inverse[l][l].re;
        double bias = 1.0 - sigma2 * diagonal;

        for (k = 0; k < layers; k++) {
            cplx t = cmul(inverse[l][k], z[k]);

            xt.re += t.re;
            xt.im += t.im;
        }
        if (sigma2 > 0.0) {
            sinr[l] = 1.0 / (sigma2 * diagonal) - 1.0;
            if (bias > 0.0) {
                x_re[l] = xt.re / bias;
                x_im[l] = xt.im / bias;
            }
        } else {
            sinr[l] = HUGE_VAL;
            x_re[l] = xt.re;
            x_im[l] = xt.im;
        }
    }
    return 0;
}

/* bit-exact solver */

static int64_t asr(int64_t v, int s)
{
    if (s >= 63)
        return v < 0 ? -1 : 0;
    return v >> s;
}

static int64_t sat(int64_t v, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;

    if (v > hi)
        return hi;
    if (v < -hi - 1)
        return -hi - 1;
    return v;
}

/* v << k saturated to bits, for any k >= 0 */
static int64_t shift_left(int64_t v, int k, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;

    if (v == 0)
        return 0;
    if (k >= bits)
        return v > 0 ? hi : -hi - 1;
    if (v > hi >> k)
        return hi;
    if (v < (-hi - 1) >> k)
        return -hi - 1;
    return v * ((int64_t)1 << k);
}

/* half up; a left shift for s <= 0, saturating to bits */
static int64_t round_shift(int64_t v, int s, int bits)
{
    if (s > 0)
        return sat(asr(v + ((int64_t)1 << (s - 1)), s), bits);
    return shift_left(v, -s, bits);
}

static int leading_one(uint64_t v)
{
    int k = -1;

    while (v) {
        v >>= 1;
        k++;
    }
    return k;
}

/* mantissa of the given width with its top bit set, x close to xn * 2^(k - width + 1) */
static int64_t normalize(uint64_t x, int width, int *k)
{
    int64_t xn;

    *k = leading_one(x);
    if (*k <= width - 1)
        return (int64_t)(x << (width - 1 - *k));
    xn = (int64_t)(((x >> (*k - width)) + 1) >> 1);
    if (xn >> width) {
        xn = (int64_t)1 << (width - 1);
        (*k)++;
    }
    return xn;
}

static int64_t norm16(uint64_t x, int *k)
{
    return normalize(x, 16, k);
}

static int64_t norm20(uint64_t x, int *k)
{
    return normalize(x, 20, k);
}

/* rounded product with 20 fraction bits */
#define SOLVE_FRAC 20
#define SOLVE_ONE ((int64_t)1 << SOLVE_FRAC)
#define SOLVE_HALF ((int64_t)1 << (SOLVE_FRAC - 1))

static void mr(int64_t ai, int64_t aq, int64_t bi, int64_t bq, int64_t *ri, int64_t *rq)
{
    *ri = asr(ai * bi - aq * bq + SOLVE_HALF, SOLVE_FRAC);
    *rq = asr(ai * bq + aq * bi + SOLVE_HALF, SOLVE_FRAC);
}

int mqr_model_mmse_off_index(int i, int j)
{
    return i * (i - 1) / 2 + j;
}

void mqr_model_mmse_solve(const mqr_mmse_in_t *in, int32_t *x_re, int32_t *x_im, uint32_t *sinr)
{
    int64_t s_re[4][4], s_im[4][4], w_re[4], w_im[4], b_re[4][4], b_im[4][4];
    int64_t rec[4], v_re[4], v_im[4], r[4];
    int kd[4], kmin = 1000;
    int n = in->layers, nm = in->sigma_mant & 0x3ff, ns = in->sigma_exp;
    int i, j, k, l, c;

    for (i = 0; i < 4; i++) {
        x_re[i] = x_im[i] = 0;
        sinr[i] = 0;
        w_re[i] = i < n ? in->z_re[i] : 0;
        w_im[i] = i < n ? in->z_im[i] : 0;
        for (j = 0; j < 4; j++) {
            int active = i < n && j < n;

            b_re[i][j] = i == j ? SOLVE_ONE : 0;
            b_im[i][j] = 0;
            if (i == j) {
                s_re[i][j] = active ? in->a_diag[i] : 0;
                s_im[i][j] = 0;
            } else if (i > j) {
                s_re[i][j] = active ? in->a_off_re[mqr_model_mmse_off_index(i, j)] : 0;
                s_im[i][j] = active ? in->a_off_im[mqr_model_mmse_off_index(i, j)] : 0;
            } else {
                s_re[i][j] = s_im[i][j] = 0;
            }
        }
    }

    /* ldl factorization, forward substitution and the inverse factor */
    for (j = 0; j < 4; j++) {
        int64_t l_re[4], l_im[4];
        int64_t d = s_re[j][j] > 1 ? s_re[j][j] : 1;
        int64_t dn = norm20((uint64_t)d, &kd[j]);

        rec[j] = mqr_model_eq_recip20((int)dn);
        for (i = j + 1; i < 4; i++) {
            l_re[i] = sat(asr(s_re[i][j] * rec[j] + ((int64_t)1 << kd[j]), kd[j] + 1), 24);
            l_im[i] = sat(asr(s_im[i][j] * rec[j] + ((int64_t)1 << kd[j]), kd[j] + 1), 24);
        }
        for (i = j + 1; i < 4; i++) {
            for (k = j + 1; k <= i; k++) {
                int64_t ti = asr(l_re[i] * s_re[k][j] + l_im[i] * s_im[k][j] + SOLVE_HALF, SOLVE_FRAC);
                int64_t tq = asr(l_im[i] * s_re[k][j] - l_re[i] * s_im[k][j] + SOLVE_HALF, SOLVE_FRAC);

                s_re[i][k] = sat(s_re[i][k] - ti, 24);
                if (i != k)
                    s_im[i][k] = sat(s_im[i][k] - tq, 24);
            }
        }
        for (i = j + 1; i < 4; i++) {
            int64_t ti, tq;

            mr(l_re[i], l_im[i], w_re[j], w_im[j], &ti, &tq);
            w_re[i] = sat(w_re[i] - ti, 24);
            w_im[i] = sat(w_im[i] - tq, 24);
            for (c = 0; c <= j; c++) {
                mr(l_re[i], l_im[i], b_re[j][c], b_im[j][c], &ti, &tq);
                b_re[i][c] = sat(b_re[i][c] - ti, 24);
                b_im[i][c] = sat(b_im[i][c] - tq, 24);
            }
        }
    }

    /* back substitution scaled by the smallest pivot */
    for (i = 0; i < n; i++)
        if (kd[i] < kmin)
            kmin = kd[i];
    for (i = 0; i < 4; i++) {
        int h = 17 + kd[i] - kmin;

        v_re[i] = i < n ? sat(asr(w_re[i] * rec[i] + ((int64_t)1 << (h - 1)), h), 28) : 0;
        v_im[i] = i < n ? sat(asr(w_im[i] * rec[i] + ((int64_t)1 << (h - 1)), h), 28) : 0;
    }

    /* sigma^2 / d_i with 24 fraction bits */
    for (i = 0; i < n; i++) {
        int64_t p = (int64_t)nm * rec[i];
        int t = kd[i] - ns - 3;

        if (t > 0)
            r[i] = t >= 62 ? 0 : (p + ((int64_t)1 << (t - 1))) >> t;
        else
            r[i] = p == 0 ? 0 : -t >= 30 ? (int64_t)1 << 24 : p << -t;
        if (r[i] > (int64_t)1 << 24)
            r[i] = (int64_t)1 << 24;
    }

    for (l = 0; l < n; l++) {
        int64_t sum_re = v_re[l] * SOLVE_ONE, sum_im = v_im[l] * SOLVE_ONE, q = r[l], beta, bn, rb;
        int64_t nl[2];
        int kb, s_l, e;

        for (i = l + 1; i < n; i++) {
            int64_t m;

            sum_re += b_re[i][l] * v_re[i] + b_im[i][l] * v_im[i];
            sum_im += b_re[i][l] * v_im[i] - b_im[i][l] * v_re[i];
            m = (b_re[i][l] * b_re[i][l] + b_im[i][l] * b_im[i][l] + ((int64_t)1 << 23)) >> 24;
            if (m > (1 << 24) - 1)
                m = (1 << 24) - 1;
            q += (m * r[i] + (1 << 15)) >> 16;
        }
        nl[0] = sat(asr(sum_re + SOLVE_HALF, SOLVE_FRAC), 32);
        nl[1] = sat(asr(sum_im + SOLVE_HALF, SOLVE_FRAC), 32);

        /* a void layer leaves as zero */
        if (q >= (int64_t)1 << 24)
            continue;
        beta = ((int64_t)1 << 24) - q;
        bn = norm20((uint64_t)beta, &kb);
        rb = mqr_model_eq_recip20((int)bn);

        s_l = in->a_exp - in->z_exp + kmin + kb - 12;
        for (e = 0; e < 2; e++) {
            int64_t half, np;

            if (s_l >= 28)
                half = sat(asr(nl[e], s_l - 28), 29);
            else
                half = shift_left(nl[e], 28 - s_l, 29);
            np = sat(asr(half + 1, 1), 28);
            (e ? x_im : x_re)[l] = (int32_t)sat(asr(np * rb + ((int64_t)1 << 30), 31), 16);
        }

        if (q == 0) {
            sinr[l] = 65535;
        } else {
            int kq, u;
            int64_t qn = norm16((uint64_t)q, &kq);
            int64_t rq = mqr_model_eq_recip((int)qn);
            int64_t value;

            u = 30 + kq - kb;
            if (u <= 0)
                value = 65535;
            else if (u >= 62)
                value = 0;
            else
                value = (bn * rq + ((int64_t)1 << (u - 1))) >> u;
            sinr[l] = value > 65535 ? 65535 : (uint32_t)value;
        }
    }
}

/* solver words from the exact gram and matched-filter sums */
void mqr_model_mmse_normalize(int layers, const int64_t *g_diag, const int64_t *g_off_re,
                              const int64_t *g_off_im, int ge, const int64_t *z_re,
                              const int64_t *z_im, int xe, uint32_t noise, mqr_mmse_in_t *out)
{
    int64_t largest = 0;
    uint64_t bits = 0;
    int ne = (int)((noise >> 10) & 0x3f);
    int i, j, ka, kz, sa, sz;

    if (ne >= 32)
        ne -= 64;
    out->layers = layers;
    for (i = 0; i < layers; i++)
        if (g_diag[i] > largest)
            largest = g_diag[i];
    ka = largest > 1 ? leading_one((uint64_t)largest) : 0;
    sa = ka - 22;

    for (i = 0; i < 4; i++) {
        int64_t zi = i < layers ? z_re[i] : 0, zq = i < layers ? z_im[i] : 0;

        bits |= (uint64_t)(zi < 0 ? -zi - 1 : zi) | (uint64_t)(zq < 0 ? -zq - 1 : zq);
    }
    kz = bits > 1 ? leading_one(bits) : 0;
    sz = kz - 20;

    for (i = 0; i < 4; i++) {
        out->a_diag[i] = i < layers ? (int32_t)round_shift(g_diag[i], sa, 24) : 0;
        out->z_re[i] = i < layers ? (int32_t)round_shift(z_re[i], sz, 24) : 0;
        out->z_im[i] = i < layers ? (int32_t)round_shift(z_im[i], sz, 24) : 0;
        for (j = 0; j < i; j++) {
            int o = mqr_model_mmse_off_index(i, j);

            out->a_off_re[o] = i < layers ? (int32_t)round_shift(g_off_re[o], sa, 24) : 0;
            out->a_off_im[o] = i < layers ? (int32_t)round_shift(g_off_im[o], sa, 24) : 0;
        }
    }
    out->a_exp = ge + sa;
    out->z_exp = xe + sz;
    out->sigma_mant = (int)(noise & 0x3ff);
    out->sigma_exp = ne - out->a_exp < -128 ? -128 : ne - out->a_exp > 127 ? 127 : ne - out->a_exp;
}

/*
 * solver words of the void layers, after the exponents are formed: a unit pivot at the top of
 * the diagonal's range and nothing that couples the layer to the others
 */
void mqr_model_mmse_void_words(int void_layers, mqr_mmse_in_t *in)
{
    int l, m;

    for (l = 0; l < in->layers; l++) {
        if (!(void_layers >> l & 1))
            continue;
        in->a_diag[l] = (1 << 23) - 1;
        in->z_re[l] = 0;
        in->z_im[l] = 0;
        for (m = 0; m < in->layers; m++) {
            int o;

            if (m == l)
                continue;
            o = m < l ? mqr_model_mmse_off_index(l, m) : mqr_model_mmse_off_index(m, l);
            in->a_off_re[o] = 0;
            in->a_off_im[o] = 0;
        }
    }
}

/* codebook index of the descriptor's PMI: two layers on two ports skip index 0, as in TS 36.213 */
int mqr_model_mmse_codebook_index(int scheme, int ports, int layers, int pmi)
{
    if (scheme == MQR_SCHEME_CLSM && ports == 2 && layers == 2)
        return pmi + 1;
    return pmi;
}

/*
 * precoder of the RE as held by the equalizer, p[port * 4 + layer] with 19 fraction bits:
 * P/2 with P = sqrt(ports) W(i) D(i) U, so every port carries unit power
 */
void mqr_model_mmse_precoder(int scheme, int ports, int layers, int pmi, int index, int32_t *p_re,
                             int32_t *p_im)
{
    double w_re[16], w_im[16], half = sqrt((double)ports) / 2.0;
    int e;

    mqr_model_mmse_ref_precoder(scheme, ports, layers,
                                mqr_model_mmse_codebook_index(scheme, ports, layers, pmi), index, w_re,
                                w_im);
    for (e = 0; e < 16; e++) {
        p_re[e] = (int32_t)floor(w_re[e] * half * 524288.0 + 0.5);
        p_im[e] = (int32_t)floor(w_im[e] * half * 524288.0 + 0.5);
    }
}

static int64_t hold54(int64_t v)
{
    int64_t span = (int64_t)1 << 54;
    int64_t w = v & (span - 1);

    return w >= span / 2 ? w - span : w;
}

/*
 * effective channel, gram matrix with the noise on its diagonal, and matched filter, with
 * the exponents EG and EX of the sums; heff carries the exponent eh - 5, five fraction bits
 * below the lsb of h and the factor 2 of the table's P/2
 */
void mqr_model_mmse_gram(const mqr_eq_beat_t *beat, int num_antennas, int layers,
                         const int32_t *p_re, const int32_t *p_im, mqr_mmse_gram_t *out)
{
    int64_t h_re[MQR_MODEL_ANTENNAS][4], h_im[MQR_MODEL_ANTENNAS][4];
    int nm = (int)(beat->noise & 0x3ff), ne = (int)((beat->noise >> 10) & 0x3f);
    int ge = -1000, xe = -1000;
    int a, l, m, p, q;

    if (ne >= 32)
        ne -= 64;
    for (a = 0; a < num_antennas; a++) {
        if (2 * beat->h_exp[a] > ge)
            ge = 2 * beat->h_exp[a];
        if (beat->h_exp[a] + beat->y_exp[a] > xe)
            xe = beat->h_exp[a] + beat->y_exp[a];
        for (l = 0; l < 4; l++) {
            int64_t vi = 0, vq = 0;

            for (p = 0; p < 4; p++) {
                int64_t hi = beat->h_re[a][p], hq = beat->h_im[a][p];

                vi += hi * p_re[p * 4 + l] - hq * p_im[p * 4 + l];
                vq += hi * p_im[p * 4 + l] + hq * p_re[p * 4 + l];
            }
            h_re[a][l] = l < layers ? sat(asr(vi + (1 << 12), 13), 26) : 0;
            h_im[a][l] = l < layers ? sat(asr(vq + (1 << 12), 13), 26) : 0;
            out->heff_re[a][l] = (int32_t)h_re[a][l];
            out->heff_im[a][l] = (int32_t)h_im[a][l];
        }
    }

    for (l = 0; l < 4; l++) {
        out->z_re[l] = out->z_im[l] = 0;
        out->g_diag[l] = 0;
        for (m = 0; m < l; m++)
            out->g_off_re[mqr_model_mmse_off_index(l, m)] = out->g_off_im[mqr_model_mmse_off_index(l, m)] = 0;
    }
    for (a = 0; a < num_antennas; a++) {
        int sg = ge - 2 * beat->h_exp[a], sx = xe - beat->h_exp[a] - beat->y_exp[a];
        int64_t yi = beat->y_re[a], yq = beat->y_im[a];

        for (l = 0; l < layers; l++) {
            int64_t li = h_re[a][l], lq = h_im[a][l];

            out->z_re[l] = hold54(out->z_re[l] + asr(li * yi + lq * yq, sx));
            out->z_im[l] = hold54(out->z_im[l] + asr(li * yq - lq * yi, sx));
            out->g_diag[l] = hold54(out->g_diag[l] + asr(li * li + lq * lq, sg));
            for (m = 0; m < l; m++) {
                int o = mqr_model_mmse_off_index(l, m);
                int64_t mi = h_re[a][m], mq = h_im[a][m];

                out->g_off_re[o] = hold54(out->g_off_re[o] + asr(li * mi + lq * mq, sg));
                out->g_off_im[o] = hold54(out->g_off_im[o] + asr(li * mq - lq * mi, sg));
            }
        }
    }

    out->ge = ge - 10;
    out->xe = xe - 5;

    /* a layer without channel is void, whatever the noise */
    out->void_layers = 0;
    for (l = 0; l < layers; l++)
        if (out->g_diag[l] == 0)
            out->void_layers |= 1 << l;

    /* noise variance in the lsb of g */
    q = ne - out->ge;
    for (l = 0; l < layers; l++) {
        int64_t s;

        if (q >= 0) {
            s = q >= 52 ? (nm ? ((int64_t)1 << 52) - 1 : 0) : (int64_t)nm << q;
            if (s > ((int64_t)1 << 52) - 1)
                s = ((int64_t)1 << 52) - 1;
        } else
            s = -q >= 62 ? 0 : ((int64_t)nm + ((int64_t)1 << (-q - 1))) >> -q;
        out->g_diag[l] += s;
    }
}
