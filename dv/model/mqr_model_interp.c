#include <math.h>
#include <stdlib.h>

#include "mqr_model.h"

static int32_t sat18(int64_t v)
{
    if (v > 131071)
        return 131071;
    if (v < -131072)
        return -131072;
    return (int32_t)v;
}

/* one's complement magnitude, below 2^17 for an 18-bit value */
static int64_t magnitude(int32_t v)
{
    return v >= 0 ? v : -(int64_t)v - 1;
}

/* sat18((v + 2^(k-1)) >>> k), v exact, k from 0; 0 from k = 41 on */
static int32_t round_shift(int64_t v, int k)
{
    if (k >= 41)
        return 0;
    if (k == 0)
        return sat18(v);
    return sat18((v + ((int64_t)1 << (k - 1))) >> k);
}

static int64_t floor_div(int64_t num, int64_t den)
{
    int64_t q = num / den;

    if ((num % den) != 0 && ((num < 0) != (den < 0)))
        q--;
    return q;
}

int mqr_model_interp_crs_symbol(int port, int cpext, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l4 = cpext ? 3 : 4;
    int s = sym >= nsymb;
    int l = sym - nsymb * s;

    if (port < 2)
        return nsymb * s + (l >= l4 ? l4 : 0);
    if (l >= 1)
        return nsymb * s + 1;
    return 1;
}

int mqr_model_interp_k0(int port, int cell_id, int cpext, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l4 = cpext ? 3 : 4;
    int crs_sym = mqr_model_interp_crs_symbol(port, cpext, sym);
    int slot = crs_sym >= nsymb;
    int in_l4 = (crs_sym - nsymb * slot) == l4;
    int v;

    switch (port) {
    case 0:
        v = in_l4 ? 3 : 0;
        break;
    case 1:
        v = in_l4 ? 0 : 3;
        break;
    case 2:
        v = 3 * slot;
        break;
    default:
        v = (3 + 3 * slot) % 6;
        break;
    }
    return (v + cell_id % 6) % 6;
}

void mqr_model_interp_bracket(int nrb, int k0, int sc, int *m_out, int *t_out, int *d_out)
{
    int q = (sc * 2731) >> 14;
    int r = sc - 6 * q;
    int m, t, d = 6;

    if (r >= k0) {
        m = q;
        t = r - k0;
    } else {
        m = q - 1;
        t = r - k0 + 6;
    }
    if (m < 0) {
        m = 0;
        t = r - k0;
    }
    if (m > 2 * nrb - 2) {
        m = 2 * nrb - 2;
        t = t + 6;
    }
    if (m == nrb - 1) {
        d = 7;
        if (sc >= 6 * nrb)
            t = t + 1;
    }
    *m_out = m;
    *t_out = t;
    *d_out = d;
}

int mqr_model_interp_weight(int t, int d)
{
    return (int)floor_div(2 * 65536 * (int64_t)t + d, 2 * (int64_t)d);
}

int mqr_model_interp_amplitude(int pa, int pb, int ports_code, int scheme, int crs_symbol)
{
    static const double pa_db[8] = {-6.0, -4.77, -3.0, -1.77, 0.0, 1.0, 2.0, 3.0};
    static const double ratio_one_port[4] = {1.0, 0.8, 0.6, 0.4};
    static const double ratio_more_ports[4] = {1.25, 1.0, 0.75, 0.5};
    int ports = mqr_model_ports(ports_code);
    double ratio = 1.0;
    double g = (ports == 4 && scheme == MQR_SCHEME_TXDIV) ? 2.0 : 1.0;

    if (crs_symbol)
        ratio = ports == 1 ? ratio_one_port[pb & 3] : ratio_more_ports[pb & 3];
    return (int)floor(16384.0 * sqrt(pow(10.0, pa_db[pa & 7] / 10.0) * g * ratio) + 0.5);
}

int mqr_model_interp_is_crs_symbol(int ports_code, int cpext, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l4 = cpext ? 3 : 4;
    int l = sym % nsymb;

    return l == 0 || l == l4 || (mqr_model_ports(ports_code) == 4 && l == 1);
}

void mqr_model_interp(const mqr_interp_in_t *in, int num_antennas, mqr_interp_out_t *out)
{
    int nrb = mqr_model_nrb(in->bw);
    int ports = mqr_model_ports(in->ports_code);
    int crs_symbol = mqr_model_interp_is_crs_symbol(in->ports_code, in->cpext, in->sym);
    int alpha = mqr_model_interp_amplitude(in->pa, in->pb, in->ports_code, in->scheme, crs_symbol);
    int32_t a0[MQR_MODEL_PORTS] = {0}, a1[MQR_MODEL_PORTS] = {0};
    int a, p;

    for (p = 0; p < MQR_MODEL_PORTS; p++) {
        out->m[p] = -1;
        if (p < ports) {
            int k0 = mqr_model_interp_k0(p, in->cell_id, in->cpext, in->sym);
            int t, d;

            mqr_model_interp_bracket(nrb, k0, in->sc, &out->m[p], &t, &d);
            out->w1[p] = mqr_model_interp_weight(t, d);
            a0[p] = (int32_t)(((int64_t)alpha * (65536 - out->w1[p]) + 8192) >> 14);
            a1[p] = (int32_t)(((int64_t)alpha * out->w1[p] + 8192) >> 14);
            /* the estimates are root two times the channel; 18 fraction bits */
            out->a0[p] = (int32_t)(((int64_t)a0[p] * 92682 + 16384) >> 15);
            out->a1[p] = (int32_t)(((int64_t)a1[p] * 92682 + 16384) >> 15);
        }
    }

    for (a = 0; a < num_antennas; a++) {
        int e_max = -1000, x_max = -1000, e_out;

        /* exponent of the antenna from the estimate magnitudes and the weight sizes */
        for (p = 0; p < ports; p++) {
            int64_t sum = llabs((long long)a0[p]) + llabs((long long)a1[p]);
            int64_t bits = magnitude(in->h0_re[a][p]) | magnitude(in->h0_im[a][p]) |
                           magnitude(in->h1_re[a][p]) | magnitude(in->h1_im[a][p]);
            int g = sum <= 65536 ? 0 : sum <= 131072 ? 1 : sum <= 262144 ? 2 : 3;
            int l = 0;

            while (bits >> (l + 1))
                l++;
            if (in->exp[a][p] > e_max)
                e_max = in->exp[a][p];
            if (in->exp[a][p] + l + g > x_max)
                x_max = in->exp[a][p] + l + g;
        }
        e_out = x_max - 16 < -32 ? -32 : x_max - 16;
        if (e_out > e_max + 2)
            e_out = e_max + 2;
        out->h_exp[a] = e_out;
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            int64_t vr, vi;
            int k;

            if (p >= ports) {
                out->h_re[a][p] = 0;
                out->h_im[a][p] = 0;
                continue;
            }
            vr = (int64_t)out->a0[p] * in->h0_re[a][p] + (int64_t)out->a1[p] * in->h1_re[a][p];
            vi = (int64_t)out->a0[p] * in->h0_im[a][p] + (int64_t)out->a1[p] * in->h1_im[a][p];
            k = e_out + 18 - in->exp[a][p];
            out->h_re[a][p] = round_shift(vr, k);
            out->h_im[a][p] = round_shift(vi, k);
        }
    }
}
