#include <math.h>
#include <stdlib.h>

#include "mqr_model.h"

/* (v + 2^(k-1)) >>> k for k of 1 and up and |v| below 2^62 */
static int64_t round_shift(int64_t v, int k)
{
    if (k >= 63)
        return 0;
    return (v + ((int64_t)1 << (k - 1))) >> k;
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
    return (int)floor_div(2 * MQR_INTERP_ONE * (int64_t)t + d, 2 * (int64_t)d);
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
    /* alpha / sqrt(2), because the estimates are root two times the channel */
    return (int)floor(MQR_INTERP_ONE * sqrt(pow(10.0, pa_db[pa & 7] / 10.0) * g * ratio / 2.0) + 0.5);
}

int mqr_model_interp_is_crs_symbol(int ports_code, int cpext, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l4 = cpext ? 3 : 4;
    int l = sym % nsymb;

    return l == 0 || l == l4 || (mqr_model_ports(ports_code) == 4 && l == 1);
}

/* crs symbols of a port group in the subframe, below nsym; returns their count */
static int group_positions(int group, int cpext, int nsym, int *positions)
{
    static const int group0[2][4] = {{0, 4, 7, 11}, {0, 3, 6, 9}};
    static const int group1[2][2] = {{1, 8}, {1, 7}};
    const int *list = group ? group1[cpext ? 1 : 0] : group0[cpext ? 1 : 0];
    int size = group ? 2 : 4;
    int n = 0, i;

    for (i = 0; i < size; i++)
        if (list[i] < nsym)
            positions[n++] = list[i];
    return n;
}

/* round(2^24 * num / den) for den > 0; no value falls on a half */
static int time_weight(int num, int den)
{
    return (int)floor_div(2 * MQR_INTERP_ONE * (int64_t)num + den, 2 * (int64_t)den);
}

int mqr_model_interp_taps(int group, int cpext, int nsym, int ctx_number, int sym, int rule,
                          mqr_interp_taps_t *taps)
{
    int positions[4];
    int n = group_positions(group, cpext, nsym, positions);
    int first = -1, i;

    taps->count = 1;
    taps->sym[0] = n > 0 ? positions[0] : (group ? 1 : 0);
    taps->b[0] = MQR_INTERP_ONE;
    taps->ordinal[0] = 0;
    taps->sym[1] = 0;
    taps->b[1] = 0;
    taps->ordinal[1] = 0;

    for (i = 0; i < n; i++)
        if (positions[i] == sym) {
            taps->sym[0] = sym;
            taps->ordinal[0] = i;
            first = -2;
        }
    if (first == -1) {
        for (i = 0; i + 1 < n; i++)
            if (positions[i] < sym && sym < positions[i + 1])
                first = i;
        if (first < 0 && n >= 2 && sym > positions[n - 1]) {
            if (rule == MQR_INTERP_HOLD) {
                taps->sym[0] = positions[n - 1];
                taps->ordinal[0] = n - 1;
            } else {
                first = n - 2;
            }
        }
        if (first >= 0) {
            int span = positions[first + 1] - positions[first];

            taps->count = 2;
            taps->sym[0] = positions[first];
            taps->sym[1] = positions[first + 1];
            taps->ordinal[0] = first;
            taps->ordinal[1] = first + 1;
            taps->b[1] = time_weight(sym - positions[first], span);
            taps->b[0] = MQR_INTERP_ONE - taps->b[1];
        }
    }
    for (i = 0; i < 2; i++)
        taps->slot[i] = taps->ordinal[i] + (group ? 2 * (ctx_number % 2) : 0);
    return taps->count;
}

/* v >>> s for an exact v, 0 or -1 from a shift of 63 on */
static int64_t align(int64_t v, int s)
{
    return v >> (s > 63 ? 63 : s);
}

void mqr_model_interp(const mqr_interp_in_t *in, int num_antennas, mqr_interp_out_t *out)
{
    int nrb = mqr_model_nrb(in->bw);
    int ports = mqr_model_ports(in->ports_code);
    int crs_symbol = mqr_model_interp_is_crs_symbol(in->ports_code, in->cpext, in->sym);
    int64_t gamma = mqr_model_interp_amplitude(in->pa, in->pb, in->ports_code, in->scheme, crs_symbol);
    int a, p, t;

    /* weights with 24 fraction bits; each partner is the complement of a rounded product */
    for (p = 0; p < MQR_MODEL_PORTS; p++) {
        int64_t gamma_t[2];

        for (t = 0; t < 2; t++) {
            out->m[p][t] = -1;
            out->w1[p][t] = 0;
            out->a0[p][t] = 0;
            out->a1[p][t] = 0;
        }
        if (p >= ports)
            continue;
        gamma_t[1] = in->taps[p].count == 2 ? (gamma * in->taps[p].b[1] + ((int64_t)1 << 23)) >> 24 : 0;
        gamma_t[0] = gamma - gamma_t[1];
        for (t = 0; t < in->taps[p].count; t++) {
            int k0 = mqr_model_interp_k0(p, in->cell_id, in->cpext, in->taps[p].sym[t]);
            int tt, d;

            mqr_model_interp_bracket(nrb, k0, in->sc, &out->m[p][t], &tt, &d);
            out->w1[p][t] = mqr_model_interp_weight(tt, d);
            out->a1[p][t] = (int32_t)((gamma_t[t] * out->w1[p][t] + ((int64_t)1 << 23)) >> 24);
            out->a0[p][t] = (int32_t)(gamma_t[t] - out->a1[p][t]);
        }
    }

    for (a = 0; a < num_antennas; a++) {
        int64_t v_re[MQR_MODEL_PORTS] = {0}, v_im[MQR_MODEL_PORTS] = {0};
        int e_port[MQR_MODEL_PORTS] = {0};
        int e_max = -1000, c_min, c;

        /* exact sum of the taps, the smaller exponent aligned to the larger */
        for (p = 0; p < ports; p++) {
            e_port[p] = -1000;
            for (t = 0; t < in->taps[p].count; t++)
                if (in->exp[a][p][t] > e_port[p])
                    e_port[p] = in->exp[a][p][t];
            for (t = 0; t < in->taps[p].count; t++) {
                int s = e_port[p] - in->exp[a][p][t];
                int64_t tr = (int64_t)out->a0[p][t] * in->h0_re[a][p][t] + (int64_t)out->a1[p][t] * in->h1_re[a][p][t];
                int64_t ti = (int64_t)out->a0[p][t] * in->h0_im[a][p][t] + (int64_t)out->a1[p][t] * in->h1_im[a][p][t];

                v_re[p] += align(tr, s);
                v_im[p] += align(ti, s);
            }
            if (e_port[p] > e_max)
                e_max = e_port[p];
        }

        /* the smallest exponent from c_min up at which every rounded component lies inside 2^17 */
        c_min = e_max - 23 < -32 ? -32 : e_max - 23;
        for (c = c_min;; c++) {
            int fits = 1;

            for (p = 0; p < ports; p++) {
                int k = c + 24 - e_port[p];
                int64_t hr = round_shift(v_re[p], k), hi = round_shift(v_im[p], k);

                if (hr >= 131072 || hr <= -131072 || hi >= 131072 || hi <= -131072)
                    fits = 0;
            }
            if (fits)
                break;
        }
        out->c_min[a] = c_min;
        out->h_exp[a] = c;
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            int k = c + 24 - e_port[p];

            out->v_re[a][p] = p < ports ? v_re[p] : 0;
            out->v_im[a][p] = p < ports ? v_im[p] : 0;
            out->h_re[a][p] = p < ports ? (int32_t)round_shift(v_re[p], k) : 0;
            out->h_im[a][p] = p < ports ? (int32_t)round_shift(v_im[p], k) : 0;
        }
    }
}
