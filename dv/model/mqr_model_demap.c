#include "mqr_model.h"

static const int grid_gain[4] = {5793, 12953, 26546, 53406};
static const int weight_coef[4] = {32768, 6554, 1560, 386};

int mqr_model_mod_bits(int mod)
{
    return 2 * (mod + 1);
}

int mqr_model_num_layers(int scheme, int layers_field)
{
    if (scheme == MQR_SCHEME_SINGLE || scheme == MQR_SCHEME_TXDIV)
        return 1;
    return layers_field + 1;
}

int mqr_model_layer_mod(int num_layers, int mod0, int mod1, int layer)
{
    int first_cw1 = (num_layers == 4) ? 2 : 1;

    if (num_layers == 1 || layer < first_cw1)
        return mod0;
    return mod1;
}

/* odd level of one dimension from its bits c(0)..c(q-1) */
int mqr_model_level(int q, const int *c)
{
    int m = 1;
    int j;

    for (j = q - 2; j >= 0; j--)
        m = (1 << (q - 1 - j)) - (1 - 2 * c[j + 1]) * m;
    return (1 - 2 * c[0]) * m;
}

static int64_t wrap(int64_t v, int bits)
{
    int64_t span = (int64_t)1 << bits;

    v &= span - 1;
    if (v >= span / 2)
        v -= span;
    return v;
}

static int64_t asr_round(int64_t v, int shift)
{
    return (v + ((int64_t)1 << (shift - 1))) >> shift;
}

/* bit metrics of one dimension, delta[j] for bit c(j) */
static void dimension_metrics(int mod, int x, int64_t *delta)
{
    int q = mod + 1;
    int levels = 1 << q;
    int64_t y = wrap(asr_round((int64_t)x * grid_gain[mod], MQR_MODEL_EQ_FRAC + 4), 19);
    int64_t best0[4], best1[4];
    int code, j;

    for (j = 0; j < q; j++) {
        best0[j] = INT64_MAX;
        best1[j] = INT64_MAX;
    }

    for (code = 0; code < levels; code++) {
        int c[4];
        int64_t s, d;

        for (j = 0; j < q; j++)
            c[j] = (code >> j) & 1;
        s = mqr_model_level(q, c);
        d = wrap(s * s * 256 - 2 * s * y, 24);
        for (j = 0; j < q; j++) {
            if (c[j]) {
                if (d < best1[j])
                    best1[j] = d;
            } else if (d < best0[j]) {
                best0[j] = d;
            }
        }
    }

    for (j = 0; j < q; j++)
        delta[j] = wrap(best1[j] - best0[j], 25);
}

int mqr_model_demap_layer(int mod, int x_i, int x_q, int sinr, int llr_scale, int8_t *llr)
{
    int q = mod + 1;
    int qm = 2 * q;
    int64_t delta_i[4], delta_q[4];
    int64_t w1, w2, w;
    int i;

    dimension_metrics(mod, x_i, delta_i);
    dimension_metrics(mod, x_q, delta_q);

    w1 = (int64_t)(sinr & 0xffff) * (llr_scale & 0xff);
    w2 = (w1 * weight_coef[mod] + (1 << 17)) >> 18;
    w = w2 > 65535 ? 65535 : w2;

    for (i = 0; i < 8; i++)
        llr[i] = 0;
    for (i = 0; i < qm; i++) {
        int64_t delta = (i & 1) ? delta_q[i >> 1] : delta_i[i >> 1];
        int64_t product = delta * w;
        int64_t l = asr_round(product, 16);

        if (l > 127)
            l = 127;
        if (l < -127)
            l = -127;
        if (l == 0 && product != 0)
            l = product > 0 ? 1 : -1;
        llr[i] = (int8_t)l;
    }
    return qm;
}
