#include "mqr_model.h"

static int64_t asr(int64_t v, int s)
{
    if (s >= 63)
        return v < 0 ? -1 : 0;
    return v >> s;
}

static int64_t hold40(int64_t v)
{
    int64_t span = (int64_t)1 << 40;
    int64_t w = v & (span - 1);

    return w >= span / 2 ? w - span : w;
}

static int64_t saturate(int64_t v, int bits)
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

static int leading_one(uint64_t v)
{
    int k = -1;

    while (v) {
        v >>= 1;
        k++;
    }
    return k;
}

int mqr_model_eq_recip_table(int i)
{
    /* round(2^26 / (513 + 2i)), never a tie */
    return (int)(((int64_t)2 * 67108864 / (513 + 2 * i) + 1) / 2);
}

int64_t mqr_model_eq_recip(int x)
{
    int64_t r0 = mqr_model_eq_recip_table((x >> 7) & 0xff);
    int64_t p = (int64_t)x * r0;
    int64_t delta = asr(((int64_t)1 << 32) - p, 12);

    return r0 + asr(r0 * delta + ((int64_t)1 << 19), 20);
}

int mqr_model_eq_recip20_table(int i)
{
    /* round(2^28 / (1025 + 2i)), never a tie */
    return (int)(((int64_t)2 * 268435456 / (1025 + 2 * i) + 1) / 2);
}

int64_t mqr_model_eq_recip20(int x)
{
    int64_t r0 = mqr_model_eq_recip20_table((x >> 10) & 0x1ff);
    int64_t p = (int64_t)x * r0;
    int64_t delta = asr(((int64_t)1 << 37) - p, 14);

    return 8 * r0 + asr(r0 * delta + ((int64_t)1 << 19), 20);
}

int mqr_model_eq_mode(int scheme, int ports_code)
{
    int ports = mqr_model_ports(ports_code);

    if (scheme == MQR_SCHEME_SINGLE)
        return MQR_EQ_MRC;
    if (scheme == MQR_SCHEME_TXDIV)
        return ports == 1 ? MQR_EQ_MRC : ports == 2 ? MQR_EQ_SFBC : MQR_EQ_FSTD;
    return MQR_EQ_ZERO;
}

void mqr_model_eq_sums(const mqr_eq_beat_t *beat, int num_antennas, int port_a, int port_b,
                       mqr_eq_sums_t *sums)
{
    int64_t c1[MQR_MODEL_ANTENNAS][2], c2[MQR_MODEL_ANTENNAS][2], g[MQR_MODEL_ANTENNAS];
    int a;

    sums->xe = -1000;
    sums->ge = -1000;
    for (a = 0; a < num_antennas; a++) {
        int64_t ai = beat->h_re[a][port_a], aq = beat->h_im[a][port_a];
        int64_t bi = port_b >= 0 ? beat->h_re[a][port_b] : 0;
        int64_t bq = port_b >= 0 ? beat->h_im[a][port_b] : 0;
        int64_t yi = beat->y_re[a], yq = beat->y_im[a];

        c1[a][0] = ai * yi + aq * yq;
        c1[a][1] = ai * yq - aq * yi;
        c2[a][0] = bi * yi + bq * yq;
        c2[a][1] = bq * yi - bi * yq;
        g[a] = ai * ai + aq * aq + bi * bi + bq * bq;
        if (beat->h_exp[a] + beat->y_exp[a] > sums->xe)
            sums->xe = beat->h_exp[a] + beat->y_exp[a];
        if (2 * beat->h_exp[a] > sums->ge)
            sums->ge = 2 * beat->h_exp[a];
    }
    sums->c1[0] = sums->c1[1] = sums->c2[0] = sums->c2[1] = sums->g = 0;
    for (a = 0; a < num_antennas; a++) {
        int sx = sums->xe - beat->h_exp[a] - beat->y_exp[a];
        int sg = sums->ge - 2 * beat->h_exp[a];

        sums->c1[0] = hold40(sums->c1[0] + asr(c1[a][0], sx));
        sums->c1[1] = hold40(sums->c1[1] + asr(c1[a][1], sx));
        sums->c2[0] = hold40(sums->c2[0] + asr(c2[a][0], sx));
        sums->c2[1] = hold40(sums->c2[1] + asr(c2[a][1], sx));
        sums->g = hold40(sums->g + asr(g[a], sg));
    }
}

/* symbol and sinr from numerator n (exponent xn) and energy d (exponent ed) */
void mqr_model_eq_scale(const int64_t *n, int xn, int64_t d, int ed, uint32_t noise, int32_t *x,
                        uint32_t *sinr)
{
    int kd, s, i;
    int64_t dn, r;
    int nm = noise & 0x3ff;
    int ne = (int)((noise >> 10) & 0x3f);

    if (ne >= 32)
        ne -= 64;
    if (d <= 0) {
        x[0] = x[1] = 0;
        *sinr = 0;
        return;
    }
    kd = leading_one((uint64_t)d);
    if (kd > 15) {
        /* rounded to 16 bits; a carry out of bit 15 moves the leading one up */
        dn = ((d >> (kd - 16)) + 1) >> 1;
        if (dn >> 16) {
            dn >>= 1;
            kd++;
        }
    } else {
        dn = d << (15 - kd);
    }
    r = mqr_model_eq_recip((int)dn);
    s = kd + 17 - MQR_MODEL_EQ_FRAC + ed - xn;
    for (i = 0; i < 2; i++) {
        int64_t np, half;

        /* twice the target scale, floor, 29 bits; then rounded half up to 28 bits */
        if (s >= 28)
            half = saturate(asr(n[i], s - 28), 29);
        else
            half = shift_left(n[i], 28 - s, 29);
        np = saturate(asr(half + 1, 1), 28);
        x[i] = (int32_t)saturate(asr(np * r + ((int64_t)1 << 26), 27), 16);
    }

    if (nm == 0) {
        *sinr = 65535;
    } else {
        int kn = leading_one((uint64_t)nm);
        int64_t rn = mqr_model_eq_recip(nm << (15 - kn));
        int u = 26 + kn + ne - kd - ed;
        int64_t value;

        if (u <= 0) {
            *sinr = 65535;
            return;
        }
        if (u >= 62)
            value = 0;
        else
            value = (dn * rn + ((int64_t)1 << (u - 1))) >> u;
        *sinr = value > 65535 ? 65535 : (uint32_t)value;
    }
}

static void align(mqr_eq_sums_t *sums, int xp, int gp)
{
    int sx = xp - sums->xe, sg = gp - sums->ge;

    sums->c1[0] = asr(sums->c1[0], sx);
    sums->c1[1] = asr(sums->c1[1], sx);
    sums->c2[0] = asr(sums->c2[0], sx);
    sums->c2[1] = asr(sums->c2[1], sx);
    sums->g = asr(sums->g, sg);
}

void mqr_model_eq_mrc(const mqr_eq_beat_t *beat, int num_antennas, int32_t *x, uint32_t *sinr)
{
    mqr_eq_sums_t sums;

    mqr_model_eq_sums(beat, num_antennas, 0, -1, &sums);
    mqr_model_eq_scale(sums.c1, sums.xe, sums.g, sums.ge, beat->noise, x, sinr);
}

void mqr_model_eq_pair(const mqr_eq_beat_t *beat0, const mqr_eq_beat_t *beat1, int num_antennas,
                       int port_a, int port_b, int32_t *x0, int32_t *x1, uint32_t *sinr)
{
    mqr_eq_sums_t s0, s1;
    int64_t n0[2], n1[2], d;
    int xp, gp;
    uint32_t sinr1;

    mqr_model_eq_sums(beat0, num_antennas, port_a, port_b, &s0);
    mqr_model_eq_sums(beat1, num_antennas, port_a, port_b, &s1);
    xp = s0.xe > s1.xe ? s0.xe : s1.xe;
    gp = s0.ge > s1.ge ? s0.ge : s1.ge;
    align(&s0, xp, gp);
    align(&s1, xp, gp);
    n0[0] = hold40(s0.c1[0] + s1.c2[0]);
    n0[1] = hold40(s0.c1[1] + s1.c2[1]);
    n1[0] = hold40(s1.c1[0] - s0.c2[0]);
    n1[1] = hold40(s1.c1[1] - s0.c2[1]);
    d = hold40(s0.g + s1.g);
    mqr_model_eq_scale(n0, xp, d, gp - 1, beat0->noise, x0, sinr);
    mqr_model_eq_scale(n1, xp, d, gp - 1, beat0->noise, x1, &sinr1);
}

void mqr_model_eq_spatial(const mqr_eq_beat_t *beat, int num_antennas, int scheme, int ports_code,
                          int layers_field, int pmi, int index, int32_t *x_re, int32_t *x_im,
                          uint32_t *sinr)
{
    int ports = mqr_model_ports(ports_code);
    int layers = (layers_field & 3) + 1;
    int32_t p_re[16], p_im[16];
    mqr_mmse_gram_t gram;
    mqr_mmse_in_t in;
    int l;

    for (l = 0; l < MQR_MODEL_LAYERS; l++) {
        x_re[l] = 0;
        x_im[l] = 0;
        sinr[l] = 0;
    }
    if ((scheme != MQR_SCHEME_CLSM && scheme != MQR_SCHEME_OLSM) || ports < 2)
        return;

    mqr_model_mmse_precoder(scheme, ports, layers, pmi, index, p_re, p_im);
    mqr_model_mmse_gram(beat, num_antennas, layers, p_re, p_im, &gram);
    mqr_model_mmse_normalize(layers, gram.g_diag, gram.g_off_re, gram.g_off_im, gram.ge, gram.z_re,
                             gram.z_im, gram.xe, beat->noise, &in);
    mqr_model_mmse_void_words(gram.void_layers, &in);
    mqr_model_mmse_solve(&in, x_re, x_im, sinr);
    for (l = 0; l < layers; l++)
        if (gram.void_layers >> l & 1) {
            x_re[l] = 0;
            x_im[l] = 0;
            sinr[l] = 0;
        }
}
