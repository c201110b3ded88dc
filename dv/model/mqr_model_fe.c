#include <math.h>

#include "mqr_model.h"

static const int halfband_stages[8] = {0, 1, 2, 3, 4, 4, 4, 4};
static const int halfband_delay[8] = {0, 40, 60, 70, 75, 75, 75, 75};

static int sat16(int64_t v)
{
    if (v > 32767)
        return 32767;
    if (v < -32768)
        return -32768;
    return (int)v;
}

int mqr_model_fe_condition(int x, int fill, int shift, int gain, int32_t *acc)
{
    int64_t dc, y, p;

    if (shift == 0) {
        *acc = 0;
        dc = 0;
    } else {
        dc = ((int64_t)*acc + (1 << 15)) >> 16;
    }
    if (fill)
        return 0;
    y = (int64_t)x - dc;
    if (shift != 0)
        *acc = (int32_t)((int64_t)*acc + ((((int64_t)x << 16) - *acc) >> shift));
    p = y * (gain & 0xffff);
    return sat16((p + (1 << 11)) >> 12);
}

int mqr_model_fe_halfband_stages(int rate)
{
    return halfband_stages[rate & 7];
}

int mqr_model_fe_halfband_delay(int rate)
{
    return halfband_delay[rate & 7];
}

int mqr_model_fe_halfband(const int *w)
{
    int64_t sum = 855 * ((int64_t)w[0] + w[10]) - 4345 * ((int64_t)w[2] + w[8]) +
                  19874 * ((int64_t)w[4] + w[6]) + 32768 * (int64_t)w[5];

    return sat16((sum + (1 << 15)) >> 16);
}

/* counter value moved by delta Ts inside {frame count, time in frame} */
uint32_t mqr_model_fe_time_add(uint32_t stamp, int delta)
{
    int64_t frame = (stamp >> 19) & 0x3ff;
    int64_t tf = stamp & 0x7ffff;
    int64_t total = frame * 307200 + tf + delta;
    int64_t span = (int64_t)1024 * 307200;

    total = ((total % span) + span) % span;
    return (uint32_t)(((total / 307200) << 19) | (total % 307200));
}

static int trk_table[1024];
static int trk_fine[16];
static int trk_table_ready;

static void trk_build_tables(void)
{
    int k;

    for (k = 0; k < 1024; k++)
        trk_table[k] = (int)floor(32767.0 * cos(2.0 * M_PI * (k + 0.5) / 4096.0) + 0.5);
    for (k = 0; k < 16; k++)
        trk_fine[k] = (int)floor(8388608.0 * 2.0 * M_PI * (2 * k - 15) / 131072.0 + 0.5);
    trk_table_ready = 1;
}

int mqr_model_trk_fine(int m)
{
    if (!trk_table_ready)
        trk_build_tables();
    return trk_fine[m & 15];
}

void mqr_model_trk_rotate(uint32_t phase, int xi, int xq, int *yi, int *yq)
{
    int p = (int)(phase >> 16);
    int coarse = p >> 4;
    int q = (coarse >> 10) & 3;
    int i = coarse & 1023;
    int64_t fine, c, s, cos_theta, sin_theta;

    if (!trk_table_ready)
        trk_build_tables();
    fine = trk_fine[p & 15];
    switch (q) {
    case 0:
        c = trk_table[i];
        s = trk_table[1023 - i];
        break;
    case 1:
        c = -trk_table[1023 - i];
        s = trk_table[i];
        break;
    case 2:
        c = -trk_table[i];
        s = -trk_table[1023 - i];
        break;
    default:
        c = trk_table[1023 - i];
        s = -trk_table[i];
        break;
    }

    /* first-order move from the coarse angle to the fine one */
    cos_theta = c - ((s * fine + (1 << 22)) >> 23);
    sin_theta = s + ((c * fine + (1 << 22)) >> 23);
    *yi = sat16(((int64_t)xi * cos_theta + (int64_t)xq * sin_theta + (1 << 14)) >> 15);
    *yq = sat16(((int64_t)xq * cos_theta - (int64_t)xi * sin_theta + (1 << 14)) >> 15);
}

int mqr_model_trk_angle(int32_t x_in, int32_t y_in)
{
    static const int32_t atan_step[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    int32_t x = x_in, y = y_in, z = 0;
    int i;

    if (x_in < 0) {
        x = -x_in;
        y = -y_in;
        z = -32768;
    }
    for (i = 0; i < 14; i++) {
        int32_t xs = x >> i, ys = y >> i;

        if (y >= 0) {
            x += ys;
            y -= xs;
            z += atan_step[i];
        } else {
            x -= ys;
            y += xs;
            z -= atan_step[i];
        }
    }
    /* 16-bit two's complement */
    z &= 0xffff;
    return z >= 32768 ? z - 65536 : z;
}
