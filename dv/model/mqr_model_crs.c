#include <string.h>

#include "mqr_model.h"

#define GOLD_LEN 448
#define GOLD_OFFSET 1600

static uint32_t gold_key = 0xffffffffu;
static uint8_t gold_bits[GOLD_LEN];

uint32_t mqr_model_crs_cinit(int cell_id, int cpext, int sf, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l = sym % nsymb;
    int ns = 2 * sf + sym / nsymb;
    uint64_t cinit = (uint64_t)1024 * (7 * (ns + 1) + l + 1) * (2 * cell_id + 1) + 2 * cell_id +
                     (cpext ? 0 : 1);

    return (uint32_t)(cinit & 0x7fffffffu);
}

static void gold_sequence(uint32_t cinit)
{
    static uint8_t x1[GOLD_OFFSET + GOLD_LEN + 31], x2[GOLD_OFFSET + GOLD_LEN + 31];
    int n;

    if (cinit == gold_key)
        return;
    memset(x1, 0, sizeof x1);
    x1[0] = 1;
    for (n = 0; n < 31; n++)
        x2[n] = (cinit >> n) & 1u;
    for (n = 0; n < GOLD_OFFSET + GOLD_LEN; n++) {
        x1[n + 31] = (x1[n + 3] + x1[n]) & 1;
        x2[n + 31] = (x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) & 1;
    }
    for (n = 0; n < GOLD_LEN; n++)
        gold_bits[n] = (x1[n + GOLD_OFFSET] + x2[n + GOLD_OFFSET]) & 1;
    gold_key = cinit;
}

int mqr_model_crs_gold(uint32_t cinit, int n)
{
    gold_sequence(cinit);
    return gold_bits[n];
}

static int32_t sat24(int64_t v)
{
    if (v > 8388607)
        return 8388607;
    if (v < -8388608)
        return -8388608;
    return (int32_t)v;
}

void mqr_model_crs_ls(int cell_id, int cpext, int sf, int sym, int nrb, int m, int32_t y_re,
                      int32_t y_im, int32_t *h_re, int32_t *h_im)
{
    int mp = m + 110 - nrb;
    uint32_t cinit = mqr_model_crs_cinit(cell_id, cpext, sf, sym);
    int64_t a = 1 - 2 * mqr_model_crs_gold(cinit, 2 * mp);
    int64_t b = 1 - 2 * mqr_model_crs_gold(cinit, 2 * mp + 1);
    int64_t ti = (int64_t)y_re * a + (int64_t)y_im * b;
    int64_t tq = (int64_t)y_im * a - (int64_t)y_re * b;

    /* exact: the estimate is root two times the channel */
    *h_re = sat24(ti);
    *h_im = sat24(tq);
}

static int floor_log2(uint64_t v)
{
    int l = -1;

    while (v) {
        v >>= 1;
        l++;
    }
    return l;
}

static uint64_t shift_right(uint64_t v, int s)
{
    return s >= 64 ? 0 : v >> s;
}

static int64_t asr(int64_t v, int s)
{
    if (s >= 63)
        return v < 0 ? -1 : 0;
    return v >> s;
}

uint32_t mqr_model_crs_noise_word(const mqr_crs_symbol_t *symbol, int num_antennas)
{
    int ports[2], nports = 0;
    int m_count = 2 * symbol->nrb;
    int max_exp = -1000;
    uint64_t s = 0, k;
    int a, i, m, l, q, e;
    uint64_t ms, rm, pr, mant;

    for (i = 0; i < 2; i++) {
        int p = 2 * symbol->group + i;

        if (p < mqr_model_ports(symbol->ports_code))
            ports[nports++] = p;
    }
    for (a = 0; a < num_antennas; a++)
        if (symbol->exp[a] > max_exp)
            max_exp = symbol->exp[a];

    for (a = 0; a < num_antennas; a++) {
        uint64_t d = 0;

        for (i = 0; i < nports; i++) {
            for (m = 1; m <= m_count - 2; m++) {
                int64_t dr = (int64_t)symbol->h_re[a][ports[i]][m - 1] -
                             2 * (int64_t)symbol->h_re[a][ports[i]][m] +
                             symbol->h_re[a][ports[i]][m + 1];
                int64_t di = (int64_t)symbol->h_im[a][ports[i]][m - 1] -
                             2 * (int64_t)symbol->h_im[a][ports[i]][m] +
                             symbol->h_im[a][ports[i]][m + 1];

                d += (uint64_t)(dr * dr + di * di);
            }
        }
        s += shift_right(d, 2 * (max_exp - symbol->exp[a]));
    }

    if (s == 0)
        return 0;
    k = (uint64_t)6 * num_antennas * (nports == 1 ? 1 : 2) * (m_count - 2);
    l = floor_log2(s);
    ms = l <= 15 ? s << (15 - l) : s >> (l - 15);
    q = floor_log2(k);
    if (((uint64_t)1 << q) != k)
        q++;
    rm = ((uint64_t)1 << (15 + q)) / k;
    pr = ms * rm;
    if (pr >= ((uint64_t)1 << 31)) {
        mant = pr >> 22;
        e = l + 2 * max_exp - q - 9;
    } else {
        mant = pr >> 21;
        e = l + 2 * max_exp - q - 10;
    }
    if (e > 31) {
        e = 31;
        mant = 1023;
    }
    if (e < -32)
        return 0;
    return ((uint32_t)(e & 0x3f) << 10) | (uint32_t)(mant & 0x3ff);
}

static uint32_t power_word(uint64_t s, int two_e)
{
    int l, e;
    uint64_t mant;

    if (s == 0)
        return 0;
    l = floor_log2(s);
    mant = l <= 23 ? s << (23 - l) : s >> (l - 23);
    /* the estimates are root two times the channel, so their power is halved here */
    e = l - 24 + two_e;
    return ((uint32_t)(e & 0xff) << 24) | (uint32_t)(mant & 0xffffff);
}

void mqr_model_crs_power(const mqr_crs_symbol_t *symbol, int num_antennas, uint32_t *rsrp,
                         uint32_t *rssi)
{
    int m_count = 2 * symbol->nrb;
    int nports = mqr_model_ports(symbol->ports_code);
    int max_exp = -1000;
    uint64_t r_sum = 0, i_sum = 0;
    int a, p, m;

    if (nports > 2)
        nports = 2;
    for (a = 0; a < num_antennas; a++)
        if (symbol->exp[a] > max_exp)
            max_exp = symbol->exp[a];
    for (a = 0; a < num_antennas; a++) {
        uint64_t r_a = 0, i_a = 0;

        for (p = 0; p < nports; p++) {
            for (m = 0; m < m_count; m++) {
                int64_t hr = symbol->h_re[a][p][m], hi = symbol->h_im[a][p][m];
                uint64_t energy = (uint64_t)(hr * hr + hi * hi);

                i_a += energy;
                if (p == 0)
                    r_a += energy;
            }
        }
        r_sum += shift_right(r_a, 2 * (max_exp - symbol->exp[a]));
        i_sum += shift_right(i_a, 2 * (max_exp - symbol->exp[a]));
    }
    *rsrp = power_word(r_sum, 2 * max_exp);
    *rssi = power_word(i_sum, 2 * max_exp);
}

/* fits 20-bit signed after the smallest right shift */
static void scale20(int64_t re, int64_t im, int32_t *out_re, int32_t *out_im)
{
    int s = 0;

    while (asr(re, s) > 524287 || asr(re, s) < -524288 || asr(im, s) > 524287 ||
           asr(im, s) < -524288)
        s++;
    *out_re = (int32_t)asr(re, s);
    *out_im = (int32_t)asr(im, s);
}

void mqr_model_crs_stats(const mqr_crs_symbol_t *symbol, const mqr_crs_symbol_t *previous,
                         int num_antennas, int32_t *freq_re, int32_t *freq_im, int32_t *time_re,
                         int32_t *time_im)
{
    int m_count = 2 * symbol->nrb;
    int64_t f_re[MQR_MODEL_ANTENNAS], f_im[MQR_MODEL_ANTENNAS];
    int64_t t_re[MQR_MODEL_ANTENNAS], t_im[MQR_MODEL_ANTENNAS];
    int ef[MQR_MODEL_ANTENNAS], et[MQR_MODEL_ANTENNAS];
    int ef_max = -1000, et_max = -1000;
    int64_t f_sum_re = 0, f_sum_im = 0, t_sum_re = 0, t_sum_im = 0;
    int a, m;

    for (a = 0; a < num_antennas; a++) {
        f_re[a] = f_im[a] = t_re[a] = t_im[a] = 0;
        for (m = 0; m < m_count; m++) {
            int64_t lr = symbol->h_re[a][0][m], li = symbol->h_im[a][0][m];

            if (previous) {
                int64_t pr = previous->h_re[a][0][m], pi = previous->h_im[a][0][m];

                f_re[a] += lr * pr + li * pi;
                f_im[a] += li * pr - lr * pi;
            }
            if (m + 1 < m_count) {
                int64_t nr = symbol->h_re[a][0][m + 1], ni = symbol->h_im[a][0][m + 1];

                t_re[a] += nr * lr + ni * li;
                t_im[a] += ni * lr - nr * li;
            }
        }
        ef[a] = symbol->exp[a] + (previous ? previous->exp[a] : 0);
        et[a] = 2 * symbol->exp[a];
        if (ef[a] > ef_max)
            ef_max = ef[a];
        if (et[a] > et_max)
            et_max = et[a];
    }
    for (a = 0; a < num_antennas; a++) {
        int sf = ef_max - ef[a], st = et_max - et[a];

        f_sum_re += asr(f_re[a], sf);
        f_sum_im += asr(f_im[a], sf);
        t_sum_re += asr(t_re[a], st);
        t_sum_im += asr(t_im[a], st);
    }
    scale20(f_sum_re, f_sum_im, freq_re, freq_im);
    scale20(t_sum_re, t_sum_im, time_re, time_im);
}
