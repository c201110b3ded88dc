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

static int sat19(int64_t v)
{
    if (v > 262143)
        return 262143;
    if (v < -262144)
        return -262144;
    return (int)v;
}

int mqr_model_fe_condition(int x, int fill, int shift, int gain, int32_t *acc, int *search)
{
    int64_t dc, y, p;

    if (shift == 0) {
        *acc = 0;
        dc = 0;
    } else {
        dc = ((int64_t)*acc + (1 << 15)) >> 16;
    }
    *search = 0;
    if (fill)
        return 0;
    y = (int64_t)x - dc;
    if (shift != 0)
        *acc = (int32_t)((int64_t)*acc + ((((int64_t)x << 16) - *acc) >> shift));
    p = y * (gain & 0xffff);
    *search = sat16((p + (1 << 11)) >> 12);
    return sat19((p + (1 << 8)) >> 9);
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

static int64_t trk_cos[512];
static int64_t trk_sin[512];
static int64_t trk_fine_sin[16];
static int64_t trk_fine_cos[16];
static int64_t trk_fine_residue[16];
static int trk_table_ready;

static void trk_build_tables(void)
{
    int k;

    for (k = 0; k < 512; k++) {
        double a = 2.0 * M_PI * (k + 0.5) / 4096.0;

        trk_cos[k] = (int64_t)floor(16777216.0 * cos(a) + 0.5);
        trk_sin[k] = (int64_t)floor(16777216.0 * sin(a) + 0.5);
    }
    for (k = 0; k < 16; k++) {
        double d = 2.0 * M_PI * (2 * k - 15) / 131072.0;

        trk_fine_sin[k] = (int64_t)floor(1073741824.0 * sin(d) + 0.5);
        trk_fine_cos[k] = (int64_t)floor(1073741824.0 * (1.0 - cos(d)) + 0.5);
        trk_fine_residue[k] = (int64_t)floor(1048576.0 * (M_PI / 2.0) * sin(d) + 0.5);
    }
    trk_table_ready = 1;
}

void mqr_model_trk_coarse(int k, int *tc, int *ts)
{
    if (!trk_table_ready)
        trk_build_tables();
    *tc = (int)trk_cos[k & 511];
    *ts = (int)trk_sin[k & 511];
}

void mqr_model_trk_fine(int m, int *f, int *e, int *h)
{
    if (!trk_table_ready)
        trk_build_tables();
    *f = (int)trk_fine_sin[m & 15];
    *e = (int)trk_fine_cos[m & 15];
    *h = (int)trk_fine_residue[m & 15];
}

void mqr_model_trk_cos_sin(uint32_t phase, int32_t *cosine, int32_t *sine)
{
    int p = (int)(phase >> 16);
    int coarse = p >> 4;
    int q = (coarse >> 10) & 3;
    int i = coarse & 1023;
    int m = p & 15;
    int64_t u = (int64_t)(phase & 0xffff) - 32768;
    int64_t a, b, c, s, ch, sh, fc, ec;

    if (!trk_table_ready)
        trk_build_tables();

    /* eighth wave to quarter wave */
    if (i < 512) {
        a = trk_cos[i];
        b = trk_sin[i];
    } else {
        a = trk_sin[511 - (i & 511)];
        b = trk_cos[511 - (i & 511)];
    }

    /* quadrant */
    switch (q) {
    case 0:
        c = a;
        s = b;
        break;
    case 1:
        c = -b;
        s = a;
        break;
    case 2:
        c = -a;
        s = -b;
        break;
    default:
        c = b;
        s = -a;
        break;
    }

    /* fine sine and versine with the residue to first order */
    fc = trk_fine_sin[m] + ((u * 3217 + (1 << 10)) >> 11);
    ec = trk_fine_cos[m] + ((u * trk_fine_residue[m] + (1 << 19)) >> 20);

    /* fine rotation */
    ch = c >> 6;
    sh = s >> 6;
    *cosine = (int32_t)(2 * c - ((ch * ec + sh * fc + (1 << 22)) >> 23));
    *sine = (int32_t)(2 * s - ((sh * ec - ch * fc + (1 << 22)) >> 23));
}

void mqr_model_trk_rotate(uint32_t phase, int xi, int xq, int *yi, int *yq)
{
    int32_t cosine, sine;

    mqr_model_trk_cos_sin(phase, &cosine, &sine);
    *yi = sat19(((int64_t)xi * cosine + (int64_t)xq * sine + (1 << 24)) >> 25);
    *yq = sat19(((int64_t)xq * cosine - (int64_t)xi * sine + (1 << 24)) >> 25);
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
