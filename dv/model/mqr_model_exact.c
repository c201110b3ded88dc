#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_model.h"

#define N MQR_EXACT_FFT
#define NSC MQR_EXACT_SC

static int ports_code_of(int ports)
{
    return ports == 1 ? 0 : ports == 2 ? 1 : 2;
}

mqr_exact_t *mqr_exact_new(void)
{
    return (mqr_exact_t *)calloc(1, sizeof(mqr_exact_t));
}

void mqr_exact_free(mqr_exact_t *e)
{
    free(e);
}

/* the angle 2πφ/2^32 of the oscillator at phase φ (tracking, section Oscillator) */
double mqr_exact_angle(uint32_t phase)
{
    return 2.0 * M_PI * (double)phase / 4294967296.0;
}

void mqr_exact_rotate(double angle, const double *x, double *y)
{
    double c = cos(angle), s = sin(angle);
    double re = x[0] * c + x[1] * s;
    double im = x[1] * c - x[0] * s;

    y[0] = re;
    y[1] = im;
}

/* in place, X[k] = sum x[p] e^(-j2πpk/N) */
void mqr_exact_dft(double (*x)[2])
{
    static double w[N / 2][2];
    static int ready;
    int i, j, len;

    if (!ready) {
        for (i = 0; i < N / 2; i++) {
            w[i][0] = cos(-2.0 * M_PI * i / N);
            w[i][1] = sin(-2.0 * M_PI * i / N);
        }
        ready = 1;
    }
    for (i = 1, j = 0; i < N; i++) {
        int bit = N >> 1;

        for (; j & bit; bit >>= 1)
            j ^= bit;
        j ^= bit;
        if (i < j) {
            double t0 = x[i][0], t1 = x[i][1];

            x[i][0] = x[j][0];
            x[i][1] = x[j][1];
            x[j][0] = t0;
            x[j][1] = t1;
        }
    }
    for (len = 2; len <= N; len <<= 1) {
        int stride = N / len;

        for (i = 0; i < N; i += len)
            for (j = 0; j < len / 2; j++) {
                const double *t = w[j * stride];
                double *u = x[i + j], *v = x[i + j + len / 2];
                double vr = v[0] * t[0] - v[1] * t[1];
                double vi = v[0] * t[1] + v[1] * t[0];

                v[0] = u[0] - vr;
                v[1] = u[1] - vi;
                u[0] += vr;
                u[1] += vi;
            }
    }
}

int mqr_exact_bin(int sc)
{
    return sc < NSC / 2 ? N - NSC / 2 + sc : sc - NSC / 2 + 1;
}

/* ramp e^(+j2πk·adv/N) of a window adv samples early */
void mqr_exact_ramp(mqr_exact_t *e, int sym, int rx, const double (*bins)[2], int adv)
{
    int sc;

    for (sc = 0; sc < NSC; sc++) {
        int k = mqr_exact_bin(sc);
        double angle = 2.0 * M_PI * (double)((((int64_t)k * adv) % N + N) % N) / N;
        double c = cos(angle), s = sin(angle);

        e->re[sym][rx][sc][0] = bins[k][0] * c - bins[k][1] * s;
        e->re[sym][rx][sc][1] = bins[k][0] * s + bins[k][1] * c;
    }
}

void mqr_exact_symbol(mqr_exact_t *e, int sym, int rx, const double (*window)[2], int adv)
{
    static double x[N][2];

    memcpy(x, window, sizeof x);
    mqr_exact_dft(x);
    mqr_exact_ramp(e, sym, rx, (const double (*)[2])x, adv);
}

/* least squares against the Gold sequence: y·conj(a + jb), so root two times the channel */
void mqr_exact_estimate(mqr_exact_t *e, int sym)
{
    uint32_t cinit = mqr_model_crs_cinit(e->cell_id, 0, e->sf, sym);
    int rx, sc;

    for (sc = 0; sc < NSC; sc++) {
        int port = mqr_model_crs_port(e->cell_id, ports_code_of(e->ports), 0, e->sf, sym, sc);
        int m = sc / 6;
        int mp = m + 110 - MQR_EXACT_NRB;
        int a = 1 - 2 * mqr_model_crs_gold(cinit, 2 * mp);
        int b = 1 - 2 * mqr_model_crs_gold(cinit, 2 * mp + 1);

        if (port < 0)
            continue;
        for (rx = 0; rx < e->antennas; rx++) {
            const double *y = e->re[sym][rx][sc];

            e->h[sym][rx][port][m][0] = y[0] * a + y[1] * b;
            e->h[sym][rx][port][m][1] = y[1] * a - y[0] * b;
        }
    }
}

/* amplitude of a port's PDSCH against its CRS, 3GPP TS 36.213, section 5.2 */
double mqr_exact_amplitude(int pa, int pb, int ports, int scheme, int sym)
{
    static const double pa_db[8] = {-6.0, -4.77, -3.0, -1.77, 0.0, 1.0, 2.0, 3.0};
    static const double ratio_one[4] = {1.0, 0.8, 0.6, 0.4};
    static const double ratio_more[4] = {1.25, 1.0, 0.75, 0.5};
    int l = sym % 7;
    double rho = pow(10.0, pa_db[pa & 7] / 10.0);

    if (ports == 4 && scheme == MQR_SCHEME_TXDIV)
        rho *= 2.0;
    if (l == 0 || l == 4 || (ports == 4 && l == 1))
        rho *= (ports == 1 ? ratio_one : ratio_more)[pb & 3];
    return sqrt(rho);
}

/* taps and brackets of the interpolator, with exact time and frequency weights */
void mqr_exact_channel(const mqr_exact_t *e, int sym, int sc, double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2])
{
    double alpha = mqr_exact_amplitude(e->pa, e->pb, e->ports, e->scheme, sym);
    int rx, p, t;

    memset(h, 0, sizeof(double) * MQR_MODEL_ANTENNAS * MQR_MODEL_PORTS * 2);
    for (p = 0; p < e->ports; p++) {
        mqr_interp_taps_t taps;

        mqr_model_interp_taps(p / 2, 0, e->nsym, 0, sym, MQR_INTERP_EXTRAPOLATE, &taps);
        for (t = 0; t < taps.count; t++) {
            int source = taps.sym[t];
            int k0 = mqr_model_interp_k0(p, e->cell_id, 0, source);
            double tau = taps.count == 1 ? 1.0 : (double)(sym - taps.sym[0]) / (taps.sym[1] - taps.sym[0]);
            double c = taps.count == 1 ? 1.0 : t ? tau : 1.0 - tau;
            int m, tt, d;
            double w;

            mqr_model_interp_bracket(MQR_EXACT_NRB, k0, sc, &m, &tt, &d);
            w = (double)tt / d;
            for (rx = 0; rx < e->antennas; rx++) {
                const double *h0 = e->h[source][rx][p][m], *h1 = e->h[source][rx][p][m + 1];

                h[rx][p][0] += c * alpha * ((1.0 - w) * h0[0] + w * h1[0]) / sqrt(2.0);
                h[rx][p][1] += c * alpha * ((1.0 - w) * h0[1] + w * h1[1]) / sqrt(2.0);
            }
        }
    }
}

typedef struct {
    double re, im;
} cplx;

static cplx cmul(cplx a, cplx b)
{
    cplx r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};

    return r;
}

/* conj(a)·b */
static cplx cmul_conj(cplx a, cplx b)
{
    cplx r = {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re};

    return r;
}

static cplx c_of(const double *v)
{
    cplx r = {v[0], v[1]};

    return r;
}

void mqr_exact_mrc(int antennas, const double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                   const double y[MQR_MODEL_ANTENNAS][2], double *x)
{
    cplx n = {0, 0};
    double d = 0;
    int rx;

    for (rx = 0; rx < antennas; rx++) {
        cplx t = cmul_conj(c_of(h[rx][0]), c_of(y[rx]));

        n.re += t.re;
        n.im += t.im;
        d += h[rx][0][0] * h[rx][0][0] + h[rx][0][1] * h[rx][0][1];
    }
    x[0] = n.re / d;
    x[1] = n.im / d;
}

/* SFBC: x0 = (conj(hA0)·y0 + hB1·conj(y1)) / d and x1 = (conj(hA1)·y1 - hB0·conj(y0)) / d */
void mqr_exact_pair(int antennas, const double h0[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                    const double y0[MQR_MODEL_ANTENNAS][2], const double h1[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                    const double y1[MQR_MODEL_ANTENNAS][2], int port_a, int port_b, double *x0, double *x1)
{
    cplx n0 = {0, 0}, n1 = {0, 0};
    double d = 0;
    int rx;

    for (rx = 0; rx < antennas; rx++) {
        cplx ha0 = c_of(h0[rx][port_a]), hb0 = c_of(h0[rx][port_b]);
        cplx ha1 = c_of(h1[rx][port_a]), hb1 = c_of(h1[rx][port_b]);
        cplx a0 = cmul_conj(ha0, c_of(y0[rx])), b1 = cmul_conj(c_of(y1[rx]), hb1);
        cplx a1 = cmul_conj(ha1, c_of(y1[rx])), b0 = cmul_conj(c_of(y0[rx]), hb0);

        n0.re += a0.re + b1.re;
        n0.im += a0.im + b1.im;
        n1.re += a1.re - b0.re;
        n1.im += a1.im - b0.im;
        d += ha0.re * ha0.re + ha0.im * ha0.im + hb0.re * hb0.re + hb0.im * hb0.im + ha1.re * ha1.re +
             ha1.im * ha1.im + hb1.re * hb1.re + hb1.im * hb1.im;
    }
    d /= 2.0;
    x0[0] = n0.re / d;
    x0[1] = n0.im / d;
    x1[0] = n1.re / d;
    x1[1] = n1.im / d;
}

/* zero forcing of heff = h·w·√ports, exact for a noiseless RE, by the normal equations */
void mqr_exact_spatial(int antennas, int ports, int layers, const double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                       const double y[MQR_MODEL_ANTENNAS][2], const double w_re[4][4], const double w_im[4][4],
                       double x[MQR_MODEL_LAYERS][2])
{
    double gain = sqrt((double)ports);
    cplx heff[MQR_MODEL_ANTENNAS][MQR_MODEL_LAYERS], a[MQR_MODEL_LAYERS][MQR_MODEL_LAYERS + 1];
    cplx s[MQR_MODEL_LAYERS];
    int n = layers, rx, i, j, p;

    for (rx = 0; rx < antennas; rx++)
        for (j = 0; j < n; j++) {
            heff[rx][j].re = heff[rx][j].im = 0.0;
            for (p = 0; p < ports; p++) {
                cplx w = {gain * w_re[p][j], gain * w_im[p][j]};
                cplx t = cmul(c_of(h[rx][p]), w);

                heff[rx][j].re += t.re;
                heff[rx][j].im += t.im;
            }
        }

    for (i = 0; i < n; i++)
        for (j = 0; j <= n; j++) {
            a[i][j].re = a[i][j].im = 0.0;
            for (rx = 0; rx < antennas; rx++) {
                cplx t = cmul_conj(heff[rx][i], j < n ? heff[rx][j] : c_of(y[rx]));

                a[i][j].re += t.re;
                a[i][j].im += t.im;
            }
        }

    /* gaussian elimination with partial pivoting */
    for (i = 0; i < n; i++) {
        int best = i;

        for (j = i + 1; j < n; j++)
            if (hypot(a[j][i].re, a[j][i].im) > hypot(a[best][i].re, a[best][i].im))
                best = j;
        for (j = 0; j <= n; j++) {
            cplx t = a[i][j];

            a[i][j] = a[best][j];
            a[best][j] = t;
        }
        for (j = i + 1; j < n; j++) {
            double m2 = a[i][i].re * a[i][i].re + a[i][i].im * a[i][i].im;
            cplx f = cmul_conj(a[i][i], a[j][i]);
            int k;

            f.re /= m2;
            f.im /= m2;
            for (k = i; k <= n; k++) {
                cplx t = cmul(f, a[i][k]);

                a[j][k].re -= t.re;
                a[j][k].im -= t.im;
            }
        }
    }
    for (i = n - 1; i >= 0; i--) {
        cplx r = a[i][n];
        double m2 = a[i][i].re * a[i][i].re + a[i][i].im * a[i][i].im;

        for (j = i + 1; j < n; j++) {
            cplx t = cmul(a[i][j], s[j]);

            r.re -= t.re;
            r.im -= t.im;
        }
        s[i] = cmul_conj(a[i][i], r);
        s[i].re /= m2;
        s[i].im /= m2;
    }
    for (i = 0; i < n; i++) {
        x[i][0] = s[i].re;
        x[i][1] = s[i].im;
    }
}

int mqr_exact_is_spatial(int scheme)
{
    return scheme == MQR_SCHEME_CLSM || scheme == MQR_SCHEME_OLSM;
}

/* ports of an SFBC pair: 0 and 1, or with four ports 0 and 2 then 1 and 3 by pair */
void mqr_exact_pair_ports(int ports, int index, int *port_a, int *port_b)
{
    *port_a = ports == 2 ? 0 : ((index / 2) & 1);
    *port_b = ports == 2 ? 1 : *port_a + 2;
}

void mqr_exact_re(const mqr_exact_t *e, int sym, int sc, double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                  double y[MQR_MODEL_ANTENNAS][2])
{
    int rx;

    mqr_exact_channel(e, sym, sc, h);
    memset(y, 0, sizeof(double) * MQR_MODEL_ANTENNAS * 2);
    for (rx = 0; rx < e->antennas; rx++) {
        y[rx][0] = e->re[sym][rx][sc][0];
        y[rx][1] = e->re[sym][rx][sc][1];
    }
}

void mqr_exact_point(const mqr_exact_t *e, int index, int sym, int sc, int sym1, int sc1, const double w_re[4][4],
                     const double w_im[4][4], double x[MQR_MODEL_LAYERS][2])
{
    double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2], y[MQR_MODEL_ANTENNAS][2];

    memset(x, 0, sizeof(double) * MQR_MODEL_LAYERS * 2);
    mqr_exact_re(e, sym, sc, h, y);
    if (mqr_exact_is_spatial(e->scheme)) {
        mqr_exact_spatial(e->antennas, e->ports, e->layers, h, y, w_re, w_im, x);
    } else if (e->ports > 1) {
        double h1[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2], y1[MQR_MODEL_ANTENNAS][2];
        int port_a, port_b;

        mqr_exact_re(e, sym1, sc1, h1, y1);
        mqr_exact_pair_ports(e->ports, index, &port_a, &port_b);
        mqr_exact_pair(e->antennas, h, y, h1, y1, port_a, port_b, x[0], x[1]);
    } else {
        mqr_exact_mrc(e->antennas, h, y, x[0]);
    }
}
