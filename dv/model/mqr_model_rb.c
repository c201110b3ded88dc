#include <math.h>

#include "mqr_model.h"

#define RAMP_FRAC 26
/* shifts 0 to 6 of a data re */
#define RAMP_SHIFTS 7

static const int nrb_of_bw[8] = {6, 15, 25, 50, 75, 100, 100, 100};

int mqr_model_nrb(int bw)
{
    return nrb_of_bw[bw & 7];
}

int mqr_model_ports(int ports_code)
{
    return ports_code == 1 ? 2 : ports_code == 2 ? 4 : 1;
}

int mqr_model_rb_sc(int nsize, int nrb, int k)
{
    int n = 1 << (nsize + 7);
    int half = 6 * nrb;

    if (k >= n - half && k < n)
        return k - n + half;
    if (k >= 1 && k <= half)
        return k + half - 1;
    return -1;
}

static int64_t round_shift(int64_t v, int k)
{
    return (v + ((int64_t)1 << (k - 1))) >> k;
}

static int64_t saturate(int64_t v, int bits)
{
    int64_t high = ((int64_t)1 << (bits - 1)) - 1;

    if (v > high)
        return high;
    if (v < -high - 1)
        return -high - 1;
    return v;
}

static int fits(int64_t v, int bits)
{
    return saturate(v, bits) == v;
}

/* exact rotation by the fine angle, and the quadrant left to turn */
static int ramp_products(int nsize, int adv, int k, int32_t x, int32_t y, int64_t *u, int64_t *v)
{
    int adv11 = ((adv & 0x7ff) ^ 0x400) - 0x400;
    int phase = ((int)(((unsigned)k * (unsigned)adv11) & 0x7ff) << (4 - nsize)) & 0x7ff;
    int r = phase & 511;
    double angle = 2.0 * M_PI * r / 2048.0;
    int64_t c = (int64_t)floor(67108864.0 * cos(angle) + 0.5);
    int64_t s = (int64_t)floor(67108864.0 * sin(angle) + 0.5);

    *u = (int64_t)x * c - (int64_t)y * s;
    *v = (int64_t)x * s + (int64_t)y * c;
    return phase >> 9;
}

static void ramp_turn(int q, int64_t u, int64_t v, int64_t *i_out, int64_t *q_out)
{
    switch (q) {
    case 0:
        *i_out = u;
        *q_out = v;
        break;
    case 1:
        *i_out = -v;
        *q_out = u;
        break;
    case 2:
        *i_out = -u;
        *q_out = -v;
        break;
    default:
        *i_out = v;
        *q_out = -u;
        break;
    }
}

void mqr_model_rb_ramp_crs(int nsize, int adv, int k, int32_t *re, int32_t *im)
{
    int64_t u, v, i_part, q_part;
    int q = ramp_products(nsize, adv, k, *re, *im, &u, &v);

    ramp_turn(q, round_shift(u, RAMP_FRAC), round_shift(v, RAMP_FRAC), &i_part, &q_part);
    *re = (int32_t)saturate(i_part, 24);
    *im = (int32_t)saturate(q_part, 24);
}

int mqr_model_rb_ramp_data(int nsize, int adv, int k, int32_t *re, int32_t *im)
{
    int64_t u, v, i_part, q_part;
    int q = ramp_products(nsize, adv, k, *re, *im, &u, &v);
    int s;

    for (s = 0; s < RAMP_SHIFTS - 1; s++) {
        ramp_turn(q, round_shift(u, RAMP_FRAC + s), round_shift(v, RAMP_FRAC + s), &i_part, &q_part);
        if (fits(i_part, 18) && fits(q_part, 18))
            break;
    }
    if (s == RAMP_SHIFTS - 1)
        ramp_turn(q, round_shift(u, RAMP_FRAC + s), round_shift(v, RAMP_FRAC + s), &i_part, &q_part);
    *re = (int32_t)saturate(i_part, 18);
    *im = (int32_t)saturate(q_part, 18);
    return s;
}

/* port group of a crs symbol, or -1 */
int mqr_model_crs_group(int ports_code, int cpext, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l = sym % nsymb;

    if (l == 0 || l == nsymb - 3)
        return 0;
    if (l == 1 && mqr_model_ports(ports_code) == 4)
        return 1;
    return -1;
}

int mqr_model_crs_shift(int port, int cpext, int sf, int sym)
{
    int nsymb = cpext ? 6 : 7;
    int l = sym % nsymb;
    int ns = 2 * sf + (sym >= nsymb);

    switch (port) {
    case 0:
        return l == 0 ? 0 : 3;
    case 1:
        return l == 0 ? 3 : 0;
    case 2:
        return 3 * (ns % 2);
    default:
        return 3 + 3 * (ns % 2);
    }
}

int mqr_model_crs_port(int cell_id, int ports_code, int cpext, int sf, int sym, int sc)
{
    int group = mqr_model_crs_group(ports_code, cpext, sym);
    int ports = mqr_model_ports(ports_code);
    int p;

    if (group < 0)
        return -1;
    for (p = 2 * group; p < 2 * group + 2 && p < ports; p++)
        if (sc % 6 == (mqr_model_crs_shift(p, cpext, sf, sym) + cell_id % 6) % 6)
            return p;
    return -1;
}

int mqr_model_rb_sync_symbol(int tdd, int cpext, int sf, int sym)
{
    int nsymb = cpext ? 6 : 7;

    if (!tdd && (sf == 0 || sf == 5) && (sym == nsymb - 2 || sym == nsymb - 1))
        return 1;
    if (tdd && (sf == 0 || sf == 5) && sym == 2 * nsymb - 1)
        return 1;
    if (tdd && (sf == 1 || sf == 6) && sym == 2)
        return 1;
    if (sf == 0 && sym >= nsymb && sym <= nsymb + 3)
        return 1;
    return 0;
}

int mqr_model_rb_data_symbol(int cfi, int sym)
{
    return sym >= (cfi > 1 ? cfi : 1);
}

int mqr_model_rb_is_data(const mqr_ctx_t *ctx, int cell_id, int cpext, int tdd, int sym, int sc)
{
    int nrb = mqr_model_nrb(ctx->bw);
    int c0 = 6 * nrb - 36;

    if (!mqr_model_rb_data_symbol(ctx->cfi, sym))
        return 0;
    if (!((ctx->rb[(sc / 12) >> 5] >> ((sc / 12) & 31)) & 1u))
        return 0;
    if (mqr_model_crs_port(cell_id, ctx->ports, cpext, ctx->sf, sym, sc) >= 0)
        return 0;
    if (mqr_model_rb_sync_symbol(tdd, cpext, ctx->sf, sym) && sc >= c0 && sc <= c0 + 71)
        return 0;
    return 1;
}

int mqr_model_est_slot(int port, int ctx_number, int cpext, int sym)
{
    static const int group0[2][4] = {{0, 4, 7, 11}, {0, 3, 6, 9}};
    static const int group1[2][2] = {{1, 8}, {1, 7}};
    int ordinal = 0;
    int i;

    if (port < 2) {
        for (i = 0; i < 4; i++)
            if (group0[cpext][i] <= sym)
                ordinal = i;
        return ordinal;
    }
    for (i = 0; i < 2; i++)
        if (group1[cpext][i] <= sym)
            ordinal = i;
    return ordinal + 2 * (ctx_number % 2);
}

void mqr_model_ctx_unpack(const uint32_t *words, mqr_ctx_t *ctx)
{
    int i;

    /* context field word as laid out in the context table, bit 0 of words[0] first */
#define CTX_BITS(lsb, width) ((int)mqr_model_bits(words, lsb, width))
    ctx->sf = CTX_BITS(0, 4);
    ctx->nsym = CTX_BITS(4, 4);
    ctx->bw = CTX_BITS(8, 3);
    ctx->ports = CTX_BITS(11, 2);
    ctx->cfi = CTX_BITS(13, 3);
    ctx->scheme = CTX_BITS(16, 2);
    ctx->layers = CTX_BITS(18, 2);
    ctx->mod0 = CTX_BITS(20, 2);
    ctx->mod1 = CTX_BITS(22, 2);
    ctx->pmi = CTX_BITS(24, 4);
    ctx->pa = CTX_BITS(28, 3);
    ctx->pb = CTX_BITS(31, 2);
    for (i = 0; i < 4; i++)
        ctx->rb[i] = (uint32_t)mqr_model_bits(words, 33 + 32 * i, i == 3 ? 4 : 32);
#undef CTX_BITS
}

uint64_t mqr_model_bits(const uint32_t *words, int lsb, int width)
{
    uint64_t v = 0;
    int i;

    for (i = 0; i < width; i++) {
        int bit = lsb + i;

        v |= (uint64_t)((words[bit >> 5] >> (bit & 31)) & 1u) << i;
    }
    return v;
}
