#include "mqr_model.h"

static int64_t sat(int64_t x, int bits)
{
    int64_t high = ((int64_t)1 << (bits - 1)) - 1;

    if (x > high)
        return high;
    if (x < -high - 1)
        return -high - 1;
    return x;
}

/* gain field 15 switches the term off */
static int64_t gain_term(int64_t x, int shift)
{
    return shift >= 15 ? 0 : x >> shift;
}

static int32_t sext(uint64_t value, int bits)
{
    int64_t v = (int64_t)(value << (64 - bits));

    return (int32_t)(v >> (64 - bits));
}

/* cp correlation */

uint32_t mqr_model_trk_corr_sample(uint64_t word)
{
    uint32_t yi = (uint32_t)(mqr_model_cond_i(word) >> 3) & 0xffffu;
    uint32_t yq = (uint32_t)(mqr_model_cond_q(word) >> 3) & 0xffffu;

    return yq << 16 | yi;
}

void mqr_model_trk_corr(int64_t *sum_re, int64_t *sum_im, uint32_t y, uint32_t s)
{
    int64_t yi = (int16_t)(y & 0xffff), yq = (int16_t)(y >> 16);
    int64_t si = (int16_t)(s & 0xffff), sq = (int16_t)(s >> 16);

    *sum_re += yi * si + yq * sq;
    *sum_im += yq * si - yi * sq;
}

int mqr_model_trk_acq_shift(int64_t sum_re, int64_t sum_im)
{
    int s;

    for (s = 0; s < 24; s++) {
        int64_t re = sum_re >> s, im = sum_im >> s;

        if (re == sat(re, 24) && im == sat(im, 24))
            break;
    }
    return s;
}

int mqr_model_trk_acq_angle(int64_t sum_re, int64_t sum_im)
{
    int s = mqr_model_trk_acq_shift(sum_re, sum_im);

    return mqr_model_trk_angle((int32_t)(sum_re >> s), (int32_t)(sum_im >> s));
}

int mqr_model_trk_cfo(int alpha)
{
    return alpha * 32;
}

/* loop statistics */

int mqr_model_trk_stat_angle(uint64_t stat)
{
    return mqr_model_trk_angle(sext(stat & 0xfffff, 20), sext((stat >> 20) & 0xfffff, 20));
}

int mqr_model_trk_freq_gain(int cpext, int sym)
{
    if (cpext)
        return sym == 3 || sym == 6 || sym == 9 ? 34953 : 0;
    if (sym == 4 || sym == 11)
        return 30615;
    return sym == 7 ? 40721 : 0;
}

int mqr_model_trk_freq_error(int alpha, int cpext, int sym)
{
    return (int)(((int64_t)alpha * mqr_model_trk_freq_gain(cpext, sym) + 2048) >> 12);
}

int mqr_model_trk_time_error(int beta, int nsize)
{
    static const int kt[5] = {341, 683, 1365, 2731, 5461};

    if (nsize < 0 || nsize > 4)
        return 0;
    return (int)sat(((-(int64_t)beta) * kt[nsize] + 2048) >> 12, 16);
}

/* statistics of CRS symbol sym are taken once the acquisition correction has
   been applied, and only when no window of symbols 0 to sym of their subframe
   took a fill sample (bit k of fill_windows for the window of symbol k) */
int mqr_model_trk_stat_taken(int corrected, uint32_t fill_windows, int sym)
{
    uint32_t up_to_sym = sym >= 31 ? 0xffffffffu : ((uint32_t)2 << sym) - 1;

    if (!corrected || sym < 0)
        return 0;
    return (fill_windows & up_to_sym) == 0;
}

/* loops */

int mqr_model_trk_loop_update(mqr_trk_loop_t *loop, int ef, int et, int slip, int gains)
{
    int freq_p = gains & 15, freq_i = (gains >> 4) & 15;
    int time_p = (gains >> 8) & 15, time_i = (gains >> 12) & 15;
    int64_t e, u;

    if (!loop->have_ref) {
        loop->ref = et;
        loop->have_ref = 1;
    }
    e = sat((int64_t)et - loop->ref - 256 * (int64_t)slip - loop->tm, 16);
    loop->e = (int)e;
    loop->rf = (int32_t)sat((int64_t)loop->rf + gain_term(ef, freq_i), 24);
    loop->cf = (int32_t)sat((int64_t)loop->cf + gain_term(ef, freq_p) + loop->rf, 24);
    loop->rt = (int32_t)sat((int64_t)loop->rt + gain_term(e, time_i), 16);
    u = sat((int64_t)loop->tm + gain_term(e, time_p) + loop->rt, 16);
    if (u >= 256) {
        loop->tm = (int32_t)(u - 256);
        return 1;
    }
    if (u <= -256) {
        loop->tm = (int32_t)(u + 256);
        return -1;
    }
    loop->tm = (int32_t)u;
    return 0;
}

int mqr_model_trk_freq_word(int freq_init, int cfo, int cf)
{
    return (int)sat((int64_t)sext((uint32_t)freq_init, 24) + cfo + cf, 24);
}
