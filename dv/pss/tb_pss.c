#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "../model/mqr_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define TAPS 128
#define SAMPLE_RATE 1.92e6
#define FRAME_TS 307200
#define HALF_FRAME_TS 153600

static const int zc_roots[3] = {25, 29, 34};
static const double hyp_hz[3] = {-9000.0, 0.0, 9000.0};

static int num_ant;
static int num_inst;
static unsigned int *samples;
static unsigned int *times;
static double complex pss_time[3][TAPS];
static double replica_scale;
static mqr_pss_cand_t model_cand[8];
static int model_count;
static uint64_t rng_state;

static double uniform(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return ((rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(void)
{
    return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform());
}

/* time-domain pss straight from the standard, 3GPP TS 36.211 section 6.11.1 */
static void build_pss(void)
{
    double peak = 0.0;

    for (int r = 0; r < 3; r++) {
        for (int m = 0; m < TAPS; m++) {
            double complex acc = 0.0;

            for (int n = 0; n < 62; n++) {
                double zc = (n <= 30) ? -M_PI * zc_roots[r] * n * (n + 1) / 63.0
                                      : -M_PI * zc_roots[r] * (n + 1) * (n + 2) / 63.0;
                int k = (n <= 30) ? n - 31 : n - 30;

                acc += cexp(I * (zc + 2.0 * M_PI * k * m / TAPS));
            }
            pss_time[r][m] = acc;
        }
    }
    for (int r = 0; r < 3; r++)
        for (int f = 0; f < 3; f++)
            for (int n = 0; n < TAPS; n++) {
                double complex h = conj(pss_time[r][n]) * cexp(-2.0 * I * M_PI * hyp_hz[f] * n / SAMPLE_RATE);

                if (fabs(creal(h)) > peak)
                    peak = fabs(creal(h));
                if (fabs(cimag(h)) > peak)
                    peak = fabs(cimag(h));
            }
    replica_scale = 127.0 / peak;
}

static int clamp16(double v)
{
    long r = lround(v);

    return r > 32767 ? 32767 : r < -32768 ? -32768 : (int)r;
}

int tb_pss_build(int seed, int num_antennas, int num_instants, int first_time, int root,
                 int true_time, double freq_hz, double amplitude, double noise_sigma)
{
    build_pss();
    rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)seed * 0x2545f4914f6cdd1dull;
    num_ant = num_antennas;
    num_inst = num_instants;
    free(samples);
    free(times);
    samples = calloc((size_t)num_instants * num_antennas, sizeof *samples);
    times = calloc((size_t)num_instants, sizeof *times);
    if (!samples || !times)
        return -1;

    for (int i = 0; i < num_instants; i++) {
        long total = (long)first_time + 16L * i;
        unsigned tf = (unsigned)(total % FRAME_TS);
        unsigned frame = (unsigned)((total / FRAME_TS) & 0x3ff);
        unsigned th = tf % HALF_FRAME_TS;
        long offset = ((long)th - true_time + HALF_FRAME_TS) % HALF_FRAME_TS;
        double complex rotation = cexp(2.0 * I * M_PI * freq_hz * i / SAMPLE_RATE);

        times[i] = (frame << 19) | tf;
        for (int a = 0; a < num_antennas; a++) {
            double complex s = 0.0;

            if (offset < 16L * TAPS) {
                double complex gain = cexp(I * (0.7 + 1.9 * a));

                s = amplitude / sqrt(62.0) * pss_time[root][offset / 16] * rotation * gain;
            }
            s += noise_sigma * (gauss() + I * gauss());
            samples[(size_t)i * num_antennas + a] =
                ((unsigned)(clamp16(cimag(s)) & 0xffff) << 16) | (unsigned)(clamp16(creal(s)) & 0xffff);
        }
    }
    return 0;
}

int tb_pss_sample(int instant, int ant)
{
    return (int)samples[(size_t)instant * num_ant + ant];
}

int tb_pss_time(int instant)
{
    return (int)times[instant];
}

static void window_of(int instant, int ant, unsigned int window[TAPS])
{
    for (int n = 0; n < TAPS; n++) {
        int src = instant - (TAPS - 1) + n;

        window[n] = src >= 0 ? samples[(size_t)src * num_ant + ant] : 0;
    }
}

static double clamp_ref(double v)
{
    return v > 131071.0 ? 131071.0 : v < -131071.0 ? -131071.0 : v;
}

/* independent double-precision correlator; 1 when the rtl value is within tolerance */
int tb_pss_corr_float(int instant, int ant, int block, int corr_i, int corr_q)
{
    unsigned int window[TAPS];
    double complex acc = 0.0;
    int root = block / 3;
    int fhyp = block % 3;

    window_of(instant, ant, window);
    for (int n = 0; n < TAPS; n++) {
        double complex x = (double)(int16_t)(window[n] & 0xffff) + I * (double)(int16_t)(window[n] >> 16);
        double complex h = conj(pss_time[root][n]) * cexp(-2.0 * I * M_PI * hyp_hz[fhyp] * n / SAMPLE_RATE);

        acc += x * h * replica_scale;
    }
    acc /= 2048.0;

    double ref_i = clamp_ref(creal(acc));
    double ref_q = clamp_ref(cimag(acc));
    double tol = 48.0 + 0.005 * cabs(acc);

    return fabs(corr_i - ref_i) <= tol && fabs(corr_q - ref_q) <= tol;
}

/* bit-exact correlator of the transaction model */
int tb_pss_corr_exact(int instant, int ant, int block, int corr_i, int corr_q)
{
    unsigned int window[TAPS];
    int ref_i, ref_q;

    window_of(instant, ant, window);
    mqr_pss_corr(window, block / 3, block % 3, &ref_i, &ref_q);
    return ref_i == corr_i && ref_q == corr_q;
}

int tb_pss_model_search(int num_instants, int start_instant, int halfframes, int thresh)
{
    model_count = mqr_pss_search(num_ant, num_instants, samples, times, start_instant, halfframes,
                                 thresh, model_cand);
    return model_count;
}

int tb_pss_model_cand(int index, int field)
{
    const mqr_pss_cand_t *c = &model_cand[index];

    switch (field) {
    case 0:
        return c->root;
    case 1:
        return (int)c->time;
    case 2:
        return c->fhyp;
    default:
        return (int)c->metric;
    }
}
