#include <math.h>

#include "mqr_model.h"

#define FFT_WORD_BITS 28
#define FFT_OUT_BITS 24
#define FFT_TWIDDLE_FRAC 20

static int32_t table_cos[512];
static int32_t table_sin[512];
static int table_ready;

long mqr_model_fft_overflows;
int mqr_model_fft_saturated;

static void build_table(void)
{
    int r;

    for (r = 0; r < 512; r++) {
        double angle = 2.0 * M_PI * r / 2048.0;

        table_cos[r] = (int32_t)floor(1048576.0 * cos(angle) + 0.5);
        table_sin[r] = (int32_t)floor(1048576.0 * sin(angle) + 0.5);
    }
    table_ready = 1;
}

void mqr_model_fft_twiddle(int m, int32_t *wr, int32_t *wi)
{
    int q = m >> 9;
    int r = m & 511;

    if (!table_ready)
        build_table();
    switch (q) {
    case 0:
        *wr = table_cos[r];
        *wi = -table_sin[r];
        break;
    case 1:
        *wr = -table_sin[r];
        *wi = -table_cos[r];
        break;
    case 2:
        *wr = -table_cos[r];
        *wi = table_sin[r];
        break;
    default:
        *wr = table_sin[r];
        *wi = table_cos[r];
        break;
    }
}

/* saturation to a word; a clip marks the symbol */
static int64_t sat(int64_t v, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;

    if (v > hi || v < -hi - 1) {
        mqr_model_fft_saturated = 1;
        return v > hi ? hi : -hi - 1;
    }
    return v;
}

/* divide by 2^k, half to even */
int64_t mqr_model_fft_round(int64_t v, int k)
{
    return (v + ((int64_t)1 << (k - 1)) - 1 + ((v >> k) & 1)) >> k;
}

static int32_t component(uint64_t word, int lsb)
{
    int32_t v = (int32_t)((word >> lsb) & 0x7ffff);

    return v >= 0x40000 ? v - 0x80000 : v;
}

int32_t mqr_model_cond_i(uint64_t word)
{
    return component(word, 0);
}

int32_t mqr_model_cond_q(uint64_t word)
{
    return component(word, 19);
}

uint64_t mqr_model_cond_pack(int32_t i_part, int32_t q_part)
{
    return ((uint64_t)(q_part & 0x7ffff) << 19) | (uint64_t)(i_part & 0x7ffff);
}

static int component_magnitude(int v)
{
    return v >= 0 ? v : -v - 1;
}

static int bit_length(uint64_t v)
{
    int bits = 0;

    while (v >> bits)
        bits++;
    return bits;
}

/* popcount of the rb bitmap, bits 0 to 99 */
int mqr_model_fft_rb_count(const uint32_t *rb)
{
    int count = 0;
    int i;

    for (i = 0; i < 100; i++)
        count += (int)((rb[i >> 5] >> (i & 31)) & 1u);
    return count;
}

/* occupancy term c of a symbol */
int mqr_model_fft_occupancy(int bw, int ports_code, int cfi, int rb_count, int tdd, int cpext, int sf,
                            int sym)
{
    static const int nrb_of_bw[8] = {6, 15, 25, 50, 75, 100, 100, 100};
    int nrb = nrb_of_bw[bw & 7];
    int allocated = rb_count < nrb ? rb_count : nrb;
    int nslot = cpext ? 6 : 7;
    int l = sym < nslot ? sym : sym - nslot;
    int crs = 0;
    int known = 0;
    int rbs_used = allocated;
    int rbs_full = nrb;
    int used, full, c;

    /* crs res per rb */
    if (l == 0 || l == nslot - 3)
        crs = ports_code == 0 ? 2 : 4;
    else if (l == 1)
        crs = ports_code >= 2 ? 4 : 0;

    /* known res of the central 72 subcarriers */
    if (!tdd && (sf == 0 || sf == 5) && (sym == nslot - 2 || sym == nslot - 1))
        known = 62;
    else if (tdd && (sf == 0 || sf == 5) && sym == 2 * nslot - 1)
        known = 62;
    else if (tdd && (sf == 1 || sf == 6) && sym == 2)
        known = 62;
    else if (sf == 0 && sym >= nslot && sym <= nslot + 3)
        known = 48;

    if (known > 0) {
        rbs_used = allocated > 7 ? allocated - 7 : 0;
        rbs_full = nrb > 7 ? nrb - 7 : 0;
    }
    used = crs * (nrb - allocated) + 12 * rbs_used + known;
    full = 12 * rbs_full + known;

    if (sym < cfi)
        return 0;
    for (c = 0; c < 11 && (used << c) < full; c++)
        ;
    return c;
}

int mqr_model_fft_shift(int n, int occupancy, const uint64_t *in)
{
    static const int size_constant[5] = {46, 48, 48, 50, 50};
    int m = 0;
    uint64_t power = 0;
    int nsize = bit_length((uint64_t)n) - 8;
    int p, by_power, by_peak, by_exponent, s;

    for (p = 0; p < n; p++) {
        int64_t i_part = mqr_model_cond_i(in[p]);
        int64_t q_part = mqr_model_cond_q(in[p]);

        m |= component_magnitude((int)i_part) | component_magnitude((int)q_part);
        power += (uint64_t)(i_part * i_part + q_part * q_part);
    }
    /* a negative difference is clamped to 0 before the halving, which then needs no floor */
    by_power = size_constant[nsize] - bit_length(power) - occupancy;
    by_power = by_power > 0 ? by_power >> 1 : 0;
    by_peak = 26 - bit_length((uint64_t)m);
    by_exponent = (size_constant[nsize] - 6) >> 1;
    s = by_power < by_peak ? by_power : by_peak;
    return s < by_exponent ? s : by_exponent;
}

static unsigned reverse_bits(unsigned k, int n)
{
    unsigned r = 0;
    int i;

    for (i = 0; i < n; i++)
        r |= ((k >> i) & 1u) << (n - 1 - i);
    return r;
}

int mqr_model_fft(int nsize, const uint64_t *in, int32_t *out_re, int32_t *out_im)
{
    return mqr_model_fft_sparse(nsize, 0, in, out_re, out_im);
}

int mqr_model_fft_sparse(int nsize, int occupancy, const uint64_t *in, int32_t *out_re, int32_t *out_im)
{
    int n = nsize + 7;
    int size = 1 << n;
    int64_t re[MQR_FFT_MAX], im[MQR_FFT_MAX];
    int shift = mqr_model_fft_shift(size, occupancy, in);
    int d, p, k;

    mqr_model_fft_saturated = 0;

    /* input */
    for (p = 0; p < size; p++) {
        re[p] = sat((int64_t)mqr_model_cond_i(in[p]) * ((int64_t)1 << (shift + 1)), FFT_WORD_BITS);
        im[p] = sat((int64_t)mqr_model_cond_q(in[p]) * ((int64_t)1 << (shift + 1)), FFT_WORD_BITS);
    }

    for (d = n - 1; d >= 0; d--) {
        int span = 1 << d;
        int second = d & 1;

        /* trivial rotation */
        if (second) {
            for (p = 0; p < size; p++) {
                if (((p >> d) & 3) == 3) {
                    int64_t t = re[p];

                    re[p] = im[p];
                    im[p] = sat(-t, FFT_WORD_BITS);
                }
            }
        }

        /* butterfly: halving on the second stage of a pair, to the bin word on the last */
        for (p = 0; p < size; p++) {
            int64_t ar, ai, cr, ci;

            if ((p >> d) & 1)
                continue;
            ar = re[p];
            ai = im[p];
            cr = re[p + span];
            ci = im[p + span];
            if (d == 0) {
                re[p] = sat(mqr_model_fft_round(ar + cr, 2), FFT_OUT_BITS);
                im[p] = sat(mqr_model_fft_round(ai + ci, 2), FFT_OUT_BITS);
                re[p + 1] = sat(mqr_model_fft_round(ar - cr, 2), FFT_OUT_BITS);
                im[p + 1] = sat(mqr_model_fft_round(ai - ci, 2), FFT_OUT_BITS);
            } else if (second) {
                re[p] = sat(mqr_model_fft_round(ar + cr, 1), FFT_WORD_BITS);
                im[p] = sat(mqr_model_fft_round(ai + ci, 1), FFT_WORD_BITS);
                re[p + span] = sat(mqr_model_fft_round(ar - cr, 1), FFT_WORD_BITS);
                im[p + span] = sat(mqr_model_fft_round(ai - ci, 1), FFT_WORD_BITS);
            } else {
                re[p] = sat(ar + cr, FFT_WORD_BITS);
                im[p] = sat(ai + ci, FFT_WORD_BITS);
                re[p + span] = sat(ar - cr, FFT_WORD_BITS);
                im[p + span] = sat(ai - ci, FFT_WORD_BITS);
            }
        }

        /* twiddle */
        if (second) {
            for (p = 0; p < size; p++) {
                int k1 = (p >> (d + 1)) & 1;
                int k2 = (p >> d) & 1;
                int n3 = p & (span - 1);
                int m = n3 * (k1 + 2 * k2) * (512 / span);
                int32_t wr, wi;
                int64_t r0 = re[p], i0 = im[p];

                mqr_model_fft_twiddle(m, &wr, &wi);
                re[p] = sat(mqr_model_fft_round(r0 * wr - i0 * wi, FFT_TWIDDLE_FRAC), FFT_WORD_BITS);
                im[p] = sat(mqr_model_fft_round(r0 * wi + i0 * wr, FFT_TWIDDLE_FRAC), FFT_WORD_BITS);
            }
        }
    }

    /* output */
    for (k = 0; k < size; k++) {
        unsigned src = reverse_bits((unsigned)k, n);

        out_re[k] = (int32_t)re[src];
        out_im[k] = (int32_t)im[src];
    }
    if (mqr_model_fft_saturated)
        mqr_model_fft_overflows++;
    return n / 2 + 4 - shift;
}
