#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_model.h"

/* case kinds */
#define KIND_POINTS 0
#define KIND_NOISY 1
#define KIND_SINGULAR 2
#define KIND_RAW 3
#define KIND_HALF 4
#define KIND_CHANNEL 5

typedef double complex cplx;

static uint64_t rng_state;

static uint32_t rng(void)
{
    rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
    return (uint32_t)(rng_state >> 33);
}

static double uniform(void)
{
    return (rng() + 0.5) / 2147483648.0;
}

static double gauss(void)
{
    return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform());
}

static int64_t round_half_up(double v)
{
    return (int64_t)floor(v + 0.5);
}

static int64_t sat(int64_t v, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;

    return v > hi ? hi : v < -hi - 1 ? -hi - 1 : v;
}

/* inverse of an n x n hermitian matrix by gauss-jordan with pivoting; 0 if singular */
static int invert(int n, cplx a[4][4], cplx inv[4][4])
{
    cplx m[4][8];
    int i, j, k;

    for (i = 0; i < n; i++)
        for (j = 0; j < 2 * n; j++)
            m[i][j] = j < n ? a[i][j] : (j - n == i ? 1.0 : 0.0);
    for (k = 0; k < n; k++) {
        int p = k;

        for (i = k + 1; i < n; i++)
            if (cabs(m[i][k]) > cabs(m[p][k]))
                p = i;
        if (cabs(m[p][k]) < 1e-300)
            return 0;
        for (j = 0; j < 2 * n; j++) {
            cplx t = m[k][j];

            m[k][j] = m[p][j];
            m[p][j] = t;
        }
        for (j = 2 * n - 1; j >= k; j--)
            m[k][j] /= m[k][k];
        for (i = 0; i < n; i++) {
            cplx f = m[i][k];

            if (i == k)
                continue;
            for (j = k; j < 2 * n; j++)
                m[i][j] -= f * m[k][j];
        }
    }
    for (i = 0; i < n; i++)
        for (j = 0; j < n; j++)
            inv[i][j] = m[i][j + n];
    return 1;
}

/* condition number of a hermitian positive matrix by power iteration on A and on its inverse */
static double condition(int n, cplx a[4][4], cplx inv[4][4])
{
    double top[2];
    int pass;

    for (pass = 0; pass < 2; pass++) {
        cplx v[4], w[4];
        double norm = 0.0;
        int it, i, j;

        for (i = 0; i < n; i++)
            v[i] = 1.0 + 0.1 * i;
        for (it = 0; it < 200; it++) {
            norm = 0.0;
            for (i = 0; i < n; i++) {
                w[i] = 0.0;
                for (j = 0; j < n; j++)
                    w[i] += (pass ? inv[i][j] : a[i][j]) * v[j];
                norm += creal(w[i] * conj(w[i]));
            }
            norm = sqrt(norm);
            if (norm == 0.0)
                return INFINITY;
            for (i = 0; i < n; i++)
                v[i] = w[i] / norm;
        }
        top[pass] = norm;
    }
    return top[0] * top[1];
}

static const int qam_k[4] = {2, 10, 42, 170};

/* one odd level of a dimension of a constellation of 2^order points */
static double qam_level(int order)
{
    int levels = 1 << order / 2;

    return (double)(2 * (int)(rng() % (uint32_t)levels) - (levels - 1));
}

/* recip20(X) of the specification (Equalizer, Reciprocal), written from its
   text for the directed cases below */
static int64_t spec_recip20(int64_t x)
{
    int64_t i = (x >> 10) & 0x1ff;
    int64_t r0 = round_half_up(262144.0 / (1.0 + (2.0 * (double)i + 1.0) / 1024.0));
    int64_t delta = (((int64_t)1 << 37) - x * r0) >> 14;

    return 8 * r0 + ((r0 * delta + ((int64_t)1 << 19)) >> 20);
}

/* the sum of layer 0 with a fraction of exactly one half: L_10 = -1/2 makes
   M_10 = 2^19, so c_10 = 2^19 v_1 has a fraction of one half for every odd
   component of v_1. a_00 = 2^22 has the reciprocal 2^21 - 2, so
   a_10 = -(2^21 + 1) is needed for L_10 = -2^19. With a_11 = 5 2^19 the
   pivots are 2^22 and 3 2^19 - 1, both normalized to 2^19 and 3 2^18
   (kmin = 20, h_1 = 17), z_0 = 0 gives u_1 = z_1 and v_0 = 0, and
   EZ - EA = 15 with no noise makes one LSB of N one LSB of the symbol word,
   so x_0 = (v_1 + 1)/2 and x_1 = v_1 */
static int half_misses;
static int half_cases;

int tb_eq_solve_half_misses(void)
{
    return half_cases == 0 ? -1 : half_misses;
}

static void half_case(mqr_mmse_in_t *in, int32_t *expect_re, int32_t *expect_im)
{
    int64_t r1 = spec_recip20(3 << 18);
    int64_t v[2];
    int32_t z[2];
    int part;

    memset(in, 0, sizeof *in);
    in->layers = 2;
    in->a_diag[0] = 1 << 22;
    in->a_diag[1] = 5 << 19;
    in->a_off_re[0] = -(1 << 21) - 1;
    in->a_exp = 0;
    in->z_exp = 15;
    for (part = 0; part < 2; part++) {
        /* from a random start, the first z_1 component that makes v_1 odd */
        int32_t sign = rng() % 2 ? 1 : -1;
        int32_t zc = sign * (100 + (int32_t)(rng() % 2000));

        for (;;) {
            v[part] = ((int64_t)zc * r1 + (1 << 16)) >> 17;
            if (v[part] & 1)
                break;
            zc += sign;
        }
        z[part] = zc;
    }
    in->z_re[1] = z[0];
    in->z_im[1] = z[1];
    expect_re[0] = (int32_t)((v[0] + 1) >> 1);
    expect_im[0] = (int32_t)((v[1] + 1) >> 1);
    expect_re[1] = (int32_t)v[0];
    expect_im[1] = (int32_t)v[1];
}

/* a random unitary matrix of order n, by gram-schmidt on gaussian columns */
static void unitary(int n, cplx u[4][4])
{
    int i, j, k;

    for (j = 0; j < n; j++) {
        double norm = 0.0;

        for (i = 0; i < n; i++)
            u[i][j] = (gauss() + I * gauss()) / sqrt(2.0);
        for (k = 0; k < j; k++) {
            cplx d = 0.0;

            for (i = 0; i < n; i++)
                d += conj(u[i][k]) * u[i][j];
            for (i = 0; i < n; i++)
                u[i][j] -= d * u[i][k];
        }
        for (i = 0; i < n; i++)
            norm += creal(u[i][j] * conj(u[i][j]));
        for (i = 0; i < n; i++)
            u[i][j] /= sqrt(norm);
    }
}

/* 18-bit word of v with exponent e, halves up */
static int32_t word_of(double v, int e)
{
    return (int32_t)sat(round_half_up(ldexp(v, -e)), 18);
}

/*
 * a noiseless re of spatial multiplexing as the ch stream carries it: channel words with the
 * largest component of each antenna in [2^16, 2^17), data words of 16 to 17 bits (sometimes
 * fewer), a codebook or large-delay cdd precoder and a condition number of at most 4. the
 * solver words come from the model's precoding and gram stages, and the reference is the exact
 * zero-forcing solution of the channel and data words with the precoder in double precision
 */
static void channel_case(int max_layers, mqr_mmse_in_t *in, double *ref_re, double *ref_im,
                         double *kappa)
{
    int na = max_layers > 2 ? 4 : 2;
    mqr_eq_beat_t beat;
    mqr_mmse_gram_t gram;
    int32_t p_re[16], p_im[16];
    double w_re[16], w_im[16];
    cplx h[4][4], heff[4][4], y[4], x[4], g[4][4], ginv[4][4], zz[4], u[4][4], v[4][4];
    int ports, scheme, layers, pmi, index, a, p, l, i, j;

    for (;;) {
        double s[4], amp = ldexp(1.0 + uniform(), (int)(rng() % 17) - 8), gain;

        ports = rng() % 2 ? 4 : 2;
        scheme = rng() % 2 ? MQR_SCHEME_CLSM : MQR_SCHEME_OLSM;
        layers = 1 + (int)(rng() % (uint32_t)(max_layers < ports ? max_layers : ports));
        if (scheme == MQR_SCHEME_OLSM && layers == 1)
            layers = 2;
        if (layers > na)
            layers = na;
        pmi = ports == 2 ? (layers == 1 ? (int)(rng() % 4) : (int)(rng() % 2)) : (int)(rng() % 16);
        index = (int)(rng() % 1200);
        gain = sqrt((double)ports);

        /* h = u s v^h with singular values 1 to 2 */
        unitary(na, u);
        unitary(ports, v);
        for (i = 0; i < 4; i++)
            s[i] = 1.0 + uniform();
        memset(h, 0, sizeof h);
        for (a = 0; a < na; a++)
            for (p = 0; p < ports; p++)
                for (i = 0; i < (na < ports ? na : ports); i++)
                    h[a][p] += amp * s[i] * u[a][i] * conj(v[p][i]);

        /* channel words */
        memset(&beat, 0, sizeof beat);
        for (a = 0; a < na; a++) {
            double top = 0.0;

            for (p = 0; p < ports; p++) {
                top = fmax(top, fabs(creal(h[a][p])));
                top = fmax(top, fabs(cimag(h[a][p])));
            }
            beat.h_exp[a] = (int)floor(log2(top)) - 16;
            for (p = 0; p < ports; p++) {
                beat.h_re[a][p] = word_of(creal(h[a][p]), beat.h_exp[a]);
                beat.h_im[a][p] = word_of(cimag(h[a][p]), beat.h_exp[a]);
                h[a][p] = ldexp(beat.h_re[a][p], beat.h_exp[a]) + I * ldexp(beat.h_im[a][p], beat.h_exp[a]);
            }
        }

        /* effective channel of the words, its gram matrix and condition */
        mqr_model_mmse_ref_precoder(scheme, ports, layers,
                                    mqr_model_mmse_codebook_index(scheme, ports, layers, pmi), index,
                                    w_re, w_im);
        for (a = 0; a < na; a++)
            for (l = 0; l < layers; l++) {
                heff[a][l] = 0.0;
                for (p = 0; p < ports; p++)
                    heff[a][l] += h[a][p] * gain * (w_re[p * 4 + l] + I * w_im[p * 4 + l]);
            }
        for (i = 0; i < layers; i++)
            for (j = 0; j < layers; j++) {
                g[i][j] = 0.0;
                for (a = 0; a < na; a++)
                    g[i][j] += conj(heff[a][i]) * heff[a][j];
            }
        if (!invert(layers, g, ginv))
            continue;
        *kappa = condition(layers, g, ginv);
        if (*kappa <= 4.0)
            break;
    }

    /* data words from the exact received values */
    /* symbols anywhere in the span of the constellations, so that some exact values lie near a
       half lsb, which constellation points avoid */
    for (l = 0; l < layers; l++)
        x[l] = 1.15 * (2.0 * uniform() - 1.0) + I * 1.15 * (2.0 * uniform() - 1.0);
    for (a = 0; a < na; a++) {
        double top;
        int e;

        y[a] = 0.0;
        for (l = 0; l < layers; l++)
            y[a] += heff[a][l] * x[l];
        top = fmax(fabs(creal(y[a])), fabs(cimag(y[a])));
        e = (int)floor(log2(top)) - 15 - (int)(rng() % 2) + (rng() % 8 == 0 ? (int)(rng() % 5) : 0);
        beat.y_exp[a] = e;
        beat.y_re[a] = word_of(creal(y[a]), e);
        beat.y_im[a] = word_of(cimag(y[a]), e);
        y[a] = ldexp(beat.y_re[a], e) + I * ldexp(beat.y_im[a], e);
    }

    /* exact zero-forcing solution of the words */
    for (i = 0; i < layers; i++) {
        zz[i] = 0.0;
        for (a = 0; a < na; a++)
            zz[i] += conj(heff[a][i]) * y[a];
    }
    for (i = 0; i < 4; i++) {
        cplx sum = 0.0;

        for (j = 0; j < layers && i < layers; j++)
            sum += ginv[i][j] * zz[j];
        ref_re[i] = creal(sum) * 512.0;
        ref_im[i] = cimag(sum) * 512.0;
    }

    /* the solver words of the model's precoding and gram stages */
    mqr_model_mmse_precoder(scheme, ports, layers, pmi, index, p_re, p_im);
    mqr_model_mmse_gram(&beat, na, layers, p_re, p_im, &gram);
    mqr_model_mmse_normalize(layers, gram.g_diag, gram.g_off_re, gram.g_off_im, gram.ge, gram.z_re,
                             gram.z_im, gram.xe, 0, in);
    mqr_model_mmse_void_words(gram.void_layers, in);
}

/* one case: the solver words, the model's words, and the double-precision
   reference, the exact solution of the solver's own words (of the channel
   words for KIND_CHANNEL) */
void tb_eq_solve_case(int seed, int kind, int max_layers, int *layers, int *a_diag,
                      int *a_off_re, int *a_off_im, int *a_exp, int *z_re, int *z_im, int *z_exp,
                      int *sigma_mant, int *sigma_exp, int *model_x_re, int *model_x_im,
                      int *model_sinr, double *ref_x_re, double *ref_x_im, double *ref_sinr,
                      double *kappa)
{
    cplx h[4][4], x[4], y[4], g[4][4], zz[4], ginv[4][4];
    double sigma2 = 0.0, scale, max_diag = 0.0, max_z = 0.0;
    mqr_mmse_in_t in;
    int32_t mx_re[4], mx_im[4];
    uint32_t ms[4];
    int n, i, j, a, ea, ez, ns = 0, nm = 0;
    int qam = 0;
    int32_t half_re[2], half_im[2];
    double channel_re[4], channel_im[4];

    rng_state = (uint64_t)seed * 0x9e3779b97f4a7c15ULL + 12345u;
    rng();
    n = 1 + (int)(rng() % (uint32_t)max_layers);
    memset(&in, 0, sizeof in);
    memset(h, 0, sizeof h);
    *kappa = 0.0;

    if (kind == KIND_HALF) {
        half_case(&in, half_re, half_im);
    } else if (kind == KIND_CHANNEL) {
        channel_case(max_layers, &in, channel_re, channel_im, kappa);
        n = in.layers;
    } else if (kind == KIND_RAW) {
        /* any words at all, including indefinite and saturating ones */
        in.layers = n;
        for (i = 0; i < 4; i++) {
            /* the diagonal stays at or above 0, as the producer guarantees */
            in.a_diag[i] = (int32_t)(rng() & 0x7fffff) >> (rng() % 24);
            in.z_re[i] = (int32_t)((int32_t)(rng() << 8) >> 8) >> (rng() % 24);
            in.z_im[i] = (int32_t)((int32_t)(rng() << 8) >> 8) >> (rng() % 24);
        }
        for (i = 0; i < 6; i++) {
            in.a_off_re[i] = (int32_t)((int32_t)(rng() << 8) >> 8) >> (rng() % 24);
            in.a_off_im[i] = (int32_t)((int32_t)(rng() << 8) >> 8) >> (rng() % 24);
        }
        in.a_exp = (int)(rng() % 256) - 128;
        in.z_exp = (int)(rng() % 256) - 128;
        in.sigma_mant = (int)(rng() % 1024);
        in.sigma_exp = (int)(rng() % 256) - 128;
        if (rng() % 4 == 0) {
            in.a_exp = (int)(rng() % 40) - 20;
            in.z_exp = in.a_exp + (int)(rng() % 10) - 5;
            in.sigma_exp = (int)(rng() % 40) - 20;
        }
    } else {
        int rx = n + (int)(rng() % (uint32_t)(5 - n));

        /* channel */
        for (;;) {
            double amp = pow(2.0, (double)(rng() % 9) - 4.0);

            for (a = 0; a < 4; a++)
                for (j = 0; j < n; j++)
                    h[a][j] = a < rx ? amp * (gauss() + I * gauss()) / sqrt(2.0) : 0.0;
            if (kind == KIND_SINGULAR) {
                /* a repeated or scaled column, or rank one */
                int src = (int)(rng() % (uint32_t)n), dst;
                cplx factor = rng() % 2 ? 1.0 : -I;

                if (n == 1)
                    break;
                dst = (src + 1 + (int)(rng() % (uint32_t)(n - 1))) % n;
                for (a = 0; a < 4; a++)
                    h[a][dst] = h[a][src] * factor;
                break;
            }
            for (i = 0; i < n; i++)
                for (j = 0; j < n; j++) {
                    g[i][j] = 0.0;
                    for (a = 0; a < 4; a++)
                        g[i][j] += conj(h[a][i]) * h[a][j];
                }
            if (!invert(n, g, ginv))
                continue;
            *kappa = condition(n, g, ginv);
            if (*kappa <= (kind == KIND_POINTS ? 4.0 : 16.0))
                break;
        }

        /* symbols of one modulation */
        qam = (int)(rng() % 4);
        for (j = 0; j < n; j++)
            x[j] = (qam_level(2 * qam + 2) + I * qam_level(2 * qam + 2)) / sqrt((double)qam_k[qam]);

        if (kind != KIND_POINTS) {
            double snr_db = kind == KIND_SINGULAR ? 20.0 + (rng() % 21) : 5.0 + (rng() % 31);

            sigma2 = 0.0;
            for (a = 0; a < 4; a++)
                for (j = 0; j < n; j++)
                    sigma2 += creal(h[a][j] * conj(h[a][j]));
            sigma2 = sigma2 / n / pow(10.0, snr_db / 10.0);
        }
        for (a = 0; a < 4; a++) {
            y[a] = 0.0;
            for (j = 0; j < n; j++)
                y[a] += h[a][j] * x[j];
            if (sigma2 > 0.0)
                y[a] += sqrt(sigma2 / 2.0) * (gauss() + I * gauss());
        }
        for (i = 0; i < n; i++) {
            zz[i] = 0.0;
            for (j = 0; j < n; j++) {
                g[i][j] = i == j ? sigma2 : 0.0;
                for (a = 0; a < 4; a++)
                    g[i][j] += conj(h[a][i]) * h[a][j];
            }
            for (a = 0; a < 4; a++)
                zz[i] += conj(h[a][i]) * y[a];
            if (creal(g[i][i]) > max_diag)
                max_diag = creal(g[i][i]);
            if (fabs(creal(zz[i])) > max_z)
                max_z = fabs(creal(zz[i]));
            if (fabs(cimag(zz[i])) > max_z)
                max_z = fabs(cimag(zz[i]));
        }

        /* the solver's formats: largest diagonal in [2^22, 2^23), z within 2^21 */
        ea = (int)floor(log2(max_diag)) - 22;
        ez = max_z > 0.0 ? (int)floor(log2(max_z)) - 20 : 0;
        scale = ldexp(1.0, -ea);
        in.layers = n;
        in.a_exp = ea;
        in.z_exp = ez;
        for (i = 0; i < n; i++) {
            in.a_diag[i] = (int32_t)sat(round_half_up(creal(g[i][i]) * scale), 24);
            in.z_re[i] = (int32_t)sat(round_half_up(ldexp(creal(zz[i]), -ez)), 24);
            in.z_im[i] = (int32_t)sat(round_half_up(ldexp(cimag(zz[i]), -ez)), 24);
            for (j = 0; j < i; j++) {
                in.a_off_re[mqr_model_mmse_off_index(i, j)] =
                    (int32_t)sat(round_half_up(creal(g[i][j]) * scale), 24);
                in.a_off_im[mqr_model_mmse_off_index(i, j)] =
                    (int32_t)sat(round_half_up(cimag(g[i][j]) * scale), 24);
            }
        }
        if (sigma2 > 0.0) {
            double s = sigma2 * scale;

            ns = (int)floor(log2(s)) - 9;
            nm = (int)round_half_up(ldexp(s, -ns));
            if (nm > 1023) {
                nm >>= 1;
                ns++;
            }
            ns = ns < -128 ? -128 : ns > 127 ? 127 : ns;
        }
        in.sigma_mant = nm;
        in.sigma_exp = ns;
    }

    mqr_model_mmse_solve(&in, mx_re, mx_im, ms);
    if (kind == KIND_HALF) {
        /* the case must reach the half it was built for */
        half_cases++;
        for (i = 0; i < 2; i++)
            if (mx_re[i] != half_re[i] || mx_im[i] != half_im[i])
                half_misses++;
    }

    *layers = in.layers;
    *a_exp = in.a_exp;
    *z_exp = in.z_exp;
    *sigma_mant = in.sigma_mant;
    *sigma_exp = in.sigma_exp;
    for (i = 0; i < 4; i++) {
        a_diag[i] = in.a_diag[i];
        z_re[i] = in.z_re[i];
        z_im[i] = in.z_im[i];
        model_x_re[i] = mx_re[i];
        model_x_im[i] = mx_im[i];
        model_sinr[i] = (int)ms[i];
        ref_x_re[i] = ref_x_im[i] = ref_sinr[i] = 0.0;
    }
    for (i = 0; i < 6; i++) {
        a_off_re[i] = in.a_off_re[i];
        a_off_im[i] = in.a_off_im[i];
    }

    if (kind == KIND_CHANNEL) {
        for (i = 0; i < n; i++) {
            ref_x_re[i] = channel_re[i];
            ref_x_im[i] = channel_im[i];
            ref_sinr[i] = -1.0;
        }
    } else if (kind != KIND_RAW && kind != KIND_HALF) {
        /* exact mmse on the solver's own words */
        cplx aw[4][4], ainv[4][4], xt[4];
        double s2 = (double)in.sigma_mant * ldexp(1.0, in.sigma_exp);

        for (i = 0; i < n; i++)
            for (j = 0; j < n; j++) {
                if (i == j)
                    aw[i][j] = in.a_diag[i];
                else if (i > j)
                    aw[i][j] = in.a_off_re[mqr_model_mmse_off_index(i, j)] +
                               I * in.a_off_im[mqr_model_mmse_off_index(i, j)];
                else
                    aw[i][j] = in.a_off_re[mqr_model_mmse_off_index(j, i)] -
                               I * in.a_off_im[mqr_model_mmse_off_index(j, i)];
            }
        if (invert(n, aw, ainv)) {
            for (i = 0; i < n; i++) {
                double q, beta;

                xt[i] = 0.0;
                for (j = 0; j < n; j++)
                    xt[i] += ainv[i][j] * (in.z_re[j] + I * in.z_im[j]);
                q = s2 * creal(ainv[i][i]);
                beta = 1.0 - q;
                xt[i] = xt[i] / beta * ldexp(512.0, in.z_exp - in.a_exp);
                ref_x_re[i] = creal(xt[i]);
                ref_x_im[i] = cimag(xt[i]);
                ref_sinr[i] = q > 0.0 ? 64.0 * beta / q : 65535.0;
            }
        }
    }
}
