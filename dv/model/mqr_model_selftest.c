#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_model.h"

static uint64_t rng_state = 0x9e3779b97f4a7c15ull;
/* a stream of its own, so that the draws of the other checks do not depend on these */
static uint64_t interp_rng_state = 0x2545f4914f6cdd1dull;

static uint32_t rng_next(uint64_t *state)
{
    *state ^= *state << 13;
    *state ^= *state >> 7;
    *state ^= *state << 17;
    return (uint32_t)(*state >> 16);
}

static uint32_t rng(void)
{
    return rng_next(&rng_state);
}

static uint32_t interp_rng(void)
{
    return rng_next(&interp_rng_state);
}

static uint64_t cond_word(int i_part, int q_part)
{
    return mqr_model_cond_pack(i_part, q_part);
}

/* a random 19-bit component with its low bits cleared */
static int cond_random(int dropped)
{
    return (((int)(rng() & 0x7ffff) ^ 0x40000) - 0x40000) & ~((1 << dropped) - 1);
}

/* exact dft of 19-bit samples in units of the 16-bit input */
static void exact_dft(int n, const uint64_t *in, double *x_re, double *x_im)
{
    int k, p;

    for (k = 0; k < n; k++) {
        double xr = 0.0, xi = 0.0;

        for (p = 0; p < n; p++) {
            double angle = -2.0 * M_PI * (double)((long)p * k % n) / n;
            double ir = mqr_model_cond_i(in[p]) / 8.0;
            double iq = mqr_model_cond_q(in[p]) / 8.0;

            xr += ir * cos(angle) - iq * sin(angle);
            xi += ir * sin(angle) + iq * cos(angle);
        }
        x_re[k] = xr;
        x_im[k] = xi;
    }
}

/* sqnr of the model against a double-precision dft, in db; the bin lsb is 2^(e - 6) */
static double fft_sqnr(int nsize, const uint64_t *in)
{
    int n = 1 << (nsize + 7);
    static int32_t out_re[MQR_FFT_MAX], out_im[MQR_FFT_MAX];
    static double x_re[MQR_FFT_MAX], x_im[MQR_FFT_MAX];
    double signal = 0.0, noise = 0.0;
    int e = mqr_model_fft(nsize, in, out_re, out_im);
    int k;

    exact_dft(n, in, x_re, x_im);
    for (k = 0; k < n; k++) {
        double dr = x_re[k] - ldexp(out_re[k], e - 6);
        double di = x_im[k] - ldexp(out_im[k], e - 6);

        signal += x_re[k] * x_re[k] + x_im[k] * x_im[k];
        noise += dr * dr + di * di;
    }
    return 10.0 * log10(signal / (noise > 0.0 ? noise : 1e-300));
}

static int fft_marked(int nsize, const uint64_t *in, const char *what)
{
    double sqnr = fft_sqnr(nsize, in);

    printf("fft n=%-4d %s: sqnr %.2f dB, saturated %d\n", 1 << (nsize + 7), what, sqnr,
           mqr_model_fft_saturated);
    return sqnr < 60.0 && !mqr_model_fft_saturated;
}

/* random qam on the used subcarriers of a bandwidth, at a complex rms in db of 32767,
   rounded to 19 bits as the front end gives it */
static void ofdm_symbol(int n, int nused, int order, double level_db, uint64_t *in)
{
    static double x_re[MQR_FFT_MAX], x_im[MQR_FFT_MAX];
    double norm = sqrt(2.0 * (order * order - 1) / 3.0);
    double scale = 8.0 * 32767.0 * pow(10.0, level_db / 20.0) / sqrt((double)nused);
    int j, k, p;

    for (k = 0; k < n; k++)
        x_re[k] = x_im[k] = 0.0;
    for (j = 0; j < nused; j++) {
        k = j < nused / 2 ? n - nused / 2 + j : j - nused / 2 + 1;
        x_re[k] = (2.0 * (rng() % order) - order + 1) / norm;
        x_im[k] = (2.0 * (rng() % order) - order + 1) / norm;
    }
    for (p = 0; p < n; p++) {
        double s_re = 0.0, s_im = 0.0;

        for (k = 0; k < n; k++) {
            double angle = 2.0 * M_PI * (double)((long)p * k % n) / n;

            if (x_re[k] == 0.0 && x_im[k] == 0.0)
                continue;
            s_re += x_re[k] * cos(angle) - x_im[k] * sin(angle);
            s_im += x_re[k] * sin(angle) + x_im[k] * cos(angle);
        }
        in[p] = cond_word((int)floor(s_re * scale + 0.5), (int)floor(s_im * scale + 0.5));
    }
}

static int check_fft(void)
{
    static uint64_t in[MQR_FFT_MAX];
    int failures = 0;
    int nsize, trial, p;

    for (nsize = 0; nsize <= 4; nsize++) {
        int n = 1 << (nsize + 7);
        double worst = 1e9;

        /* full-scale random, which must never clip */
        for (trial = 0; trial < 3; trial++) {
            double sqnr;

            for (p = 0; p < n; p++)
                in[p] = cond_word(cond_random(0), cond_random(0));
            sqnr = fft_sqnr(nsize, in);
            if (sqnr < worst)
                worst = sqnr;
            if (mqr_model_fft_saturated) {
                printf("fft n=%-4d random full scale: saturated\n", n);
                failures++;
            }
        }
        printf("fft n=%-4d random full scale: worst sqnr %.2f dB\n", n, worst);
        if (worst < 60.0)
            failures++;

        /* full-scale tone and small input */
        for (p = 0; p < n; p++) {
            double angle = 2.0 * M_PI * 37.0 * p / n;

            in[p] = cond_word((int)lrint(262143.0 * cos(angle)), (int)lrint(262143.0 * sin(angle)));
        }
        /* a tone, a small input and a constant may clip, but never without the mark */
        failures += fft_marked(nsize, in, "full-scale tone");
        for (p = 0; p < n; p++)
            in[p] = cond_word((int)(rng() & 0x1f) ^ -16, (int)(rng() & 0x1f) ^ -16);
        failures += fft_marked(nsize, in, "5-bit random");
        for (p = 0; p < n; p++)
            in[p] = cond_word(-262144, -262144);
        failures += fft_marked(nsize, in, "dc at -262144");
    }
    printf("fft saturated symbols: %ld\n", mqr_model_fft_overflows);
    return failures;
}

/* exact dft of 19-bit samples at one bin, in units of the 16-bit input */
static void exact_bin(int n, const uint64_t *in, int k, double *x_re, double *x_im)
{
    double xr = 0.0, xi = 0.0;
    int p;

    for (p = 0; p < n; p++) {
        double angle = -2.0 * M_PI * (double)((long)p * k % n) / n;
        double ir = mqr_model_cond_i(in[p]) / 8.0;
        double iq = mqr_model_cond_q(in[p]) / 8.0;

        xr += ir * cos(angle) - iq * sin(angle);
        xi += ir * sin(angle) + iq * cos(angle);
    }
    *x_re = xr;
    *x_im = xi;
}

/*
 * ofdm symbols of every bandwidth 24 to 12 dB below full scale, against the aim of 110 dB.
 * The mean error of the 48 used bins next to dc over many symbols shows the bias that a
 * rounding half up gathers there; with half to even it must stay within four standard errors
 * of zero.
 */
static int check_fft_ofdm(void)
{
    static const int nused_of_size[5] = {72, 180, 300, 600, 1200};
    static const int orders[3] = {2, 4, 16};
    static uint64_t in[MQR_FFT_MAX];
    static int32_t out_re[MQR_FFT_MAX], out_im[MQR_FFT_MAX];
    int failures = 0;
    int nsize, trial, k;

    for (nsize = 0; nsize <= 4; nsize++) {
        int n = 1 << (nsize + 7);
        double worst = 1e9;
        double sum = 0.0, square = 0.0, mean, error;
        long count = 0;

        for (trial = 0; trial < 60; trial++) {
            double level = -24.0 + 12.0 * (trial % 12) / 11.0;
            int e;

            ofdm_symbol(n, nused_of_size[nsize], orders[trial % 3], level, in);
            if (trial < 12) {
                double sqnr = fft_sqnr(nsize, in);

                if (sqnr < worst)
                    worst = sqnr;
            }
            e = mqr_model_fft(nsize, in, out_re, out_im);
            if (mqr_model_fft_saturated) {
                printf("fft n=%-4d ofdm at %.1f dB: saturated\n", n, level);
                failures++;
            }
            for (k = 1; k <= 24; k++) {
                int bin;

                for (bin = k; bin <= n - k; bin += n - 2 * k) {
                    double x_re, x_im, d_re, d_im;

                    exact_bin(n, in, bin, &x_re, &x_im);
                    d_re = out_re[bin] - ldexp(x_re, 6 - e);
                    d_im = out_im[bin] - ldexp(x_im, 6 - e);
                    sum += d_re + d_im;
                    square += d_re * d_re + d_im * d_im;
                    count += 2;
                }
            }
        }
        mean = sum / count;
        error = sqrt((square / count - mean * mean) / count);
        printf("fft n=%-4d ofdm -24 to -12 dB: worst sqnr %.2f dB, mean error of the bins next to dc "
               "%+.4f lsb, standard error %.4f\n",
               n, worst, mean, error);
        if (worst < 110.0)
            failures++;
        if (fabs(mean) > 4.0 * error)
            failures++;
    }
    return failures;
}

/*
 * rnd_k of the FFT section by hand: 0.5 and -0.5 go to 0, 1.5 to 2, -1.5 to -2, 2.5 to 2,
 * at k = 1, 2 and 20, and the values just off a tie go to the nearer integer.
 * Twiddle entries: C[0] = 2^20, S[256] = C[256] = floor(2^20 / sqrt(2) + 0.5) = 741455,
 * S[1] = floor(2^20 sin(2 pi / 2048) + 0.5) = floor(3216.99 + 0.5) = 3217, and W(768), the
 * quadrant q = 1 at r = 256, is (-S[256], -C[256]). W(1535) is (-C[511], S[511]) with C[511] = S[1].
 */
static int check_fft_rounding(void)
{
    static const int64_t cases[][3] = {
        {1, 1, 0},         {-1, 1, 0},        {3, 1, 2},        {-3, 1, -2},       {5, 1, 2},
        {-5, 1, -2},       {4, 1, 2},         {2, 2, 0},        {-2, 2, 0},        {6, 2, 2},
        {-6, 2, -2},       {10, 2, 2},        {5, 2, 1},        {7, 2, 2},         {-7, 2, -2},
        {-5, 2, -1},       {524288, 20, 0},   {-524288, 20, 0}, {1572864, 20, 2},  {-1572864, 20, -2},
        {524289, 20, 1},   {524287, 20, 0},   {-524289, 20, -1},
    };
    static const int twiddles[][3] = {
        {0, 1048576, 0}, {256, 741455, -741455}, {1, 1048571, -3217}, {768, -741455, -741455},
        {512, 0, -1048576}, {1024, -1048576, 0}, {1535, -3217, 1048571},
    };
    int failures = 0;
    unsigned i;

    for (i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        int64_t r = mqr_model_fft_round(cases[i][0], (int)cases[i][1]);

        if (r != cases[i][2]) {
            printf("fft rounding of %lld by 2^%lld: %lld, expected %lld\n", (long long)cases[i][0],
                   (long long)cases[i][1], (long long)r, (long long)cases[i][2]);
            failures++;
        }
    }
    for (i = 0; i < sizeof twiddles / sizeof twiddles[0]; i++) {
        int32_t wr, wi;

        mqr_model_fft_twiddle(twiddles[i][0], &wr, &wi);
        if (wr != twiddles[i][1] || wi != twiddles[i][2]) {
            printf("fft twiddle W(%d) = (%d, %d), expected (%d, %d)\n", twiddles[i][0], wr, wi, twiddles[i][1],
                   twiddles[i][2]);
            failures++;
        }
    }
    printf("fft rounding and twiddles: %d failures\n", failures);
    return failures;
}

/* occupancy term and shift of sparse symbols against values worked out by hand from the FFT section */
static int check_fft_sparse(void)
{
    static const int occupancy_cases[][9] = {
        {5, 1, 2, 6, 0, 0, 0, 2, 5},     {5, 1, 2, 6, 0, 0, 0, 6, 5},     {5, 1, 2, 6, 0, 0, 0, 4, 2},
        {5, 1, 2, 6, 0, 0, 0, 7, 2},     {5, 1, 2, 6, 0, 0, 0, 1, 0},     {5, 1, 2, 100, 0, 0, 0, 2, 0},
        {5, 1, 2, 0, 0, 0, 3, 2, 11},    {5, 1, 1, 0, 0, 0, 3, 4, 2},     {3, 0, 2, 10, 0, 0, 2, 7, 2},
        {5, 2, 2, 25, 0, 0, 4, 8, 1},    {2, 1, 1, 3, 1, 0, 1, 2, 3},     {5, 1, 2, 100, 1, 0, 5, 13, 0},
        {1, 0, 3, 9, 0, 1, 0, 5, 1},     {1, 0, 1, 4, 0, 1, 0, 6, 2},     {0, 0, 2, 100, 0, 0, 5, 5, 0},
        {6, 1, 1, 1, 0, 0, 9, 3, 7},     {3, 1, 1, 56, 0, 0, 2, 2, 0},
    };
    /*
     * nsize, samples, I, Q (19 bits), c, shift, exponent. (512, 512) on 2048 points: P = 2^30,
     * (50 - 31 - c) >> 1. One (8000, 0) at N = 128: P = 6.4e7 of 26 bits. (-262144, -262144) on
     * 512 points: P = 2^46 and s = 0. Nothing at N = 1024: (50 - 0 - c) >> 1, capped at 22.
     * (24, -32) on 256 points: P = 409600 of 19 bits, m = 31. One LSB at N = 128 and (1, 1) at
     * N = 2048 reach the cap of (K - 6) >> 1, 20 and 22, below the peak term 25.
     */
    static const int shift_cases[][7] = {
        {4, 2048, 512, 512, 5, 7, 2},         {4, 2048, 512, 512, 0, 9, 0},         {0, 1, 8000, 0, 11, 4, 3},
        {0, 1, 8000, 0, 0, 10, -3},           {2, 512, -262144, -262144, 3, 0, 8},  {2, 512, -262144, -262144, 2, 0, 8},
        {3, 0, 0, 0, 11, 19, -10},            {3, 0, 0, 0, 0, 22, -13},             {1, 256, 24, -32, 1, 14, -6},
        {1, 256, 24, -32, 6, 11, -3},         {0, 1, 1, 0, 0, 20, -13},             {4, 1, 1, 1, 0, 22, -13},
    };
    static uint64_t in[MQR_FFT_MAX];
    static int32_t out_re[MQR_FFT_MAX], out_im[MQR_FFT_MAX];
    int failures = 0;
    unsigned i;
    int p;

    for (i = 0; i < sizeof(occupancy_cases) / sizeof(occupancy_cases[0]); i++) {
        const int *t = occupancy_cases[i];
        int c = mqr_model_fft_occupancy(t[0], t[1], t[2], t[3], t[4], t[5], t[6], t[7]);

        if (c != t[8]) {
            printf("fft occupancy case %u: c %d, expected %d\n", i, c, t[8]);
            failures++;
        }
    }

    for (i = 0; i < sizeof(shift_cases) / sizeof(shift_cases[0]); i++) {
        const int *t = shift_cases[i];
        int n = 1 << (t[0] + 7);
        int s, e;

        for (p = 0; p < n; p++)
            in[p] = p < t[1] ? cond_word(t[2], t[3]) : 0;
        s = mqr_model_fft_shift(n, t[4], in);
        e = mqr_model_fft_sparse(t[0], t[4], in, out_re, out_im);
        if (s != t[5] || e != t[6]) {
            printf("fft sparse shift case %u: shift %d exponent %d, expected %d and %d\n", i, s, e, t[5], t[6]);
            failures++;
        }
    }

    /*
     * an impulse of one LSB at p = 0 of 128 points: s = 20, y[0] = 2^21, every twiddle on its path
     * has index 0, and three halvings and the output's 4 leave 2^16 in every bin, real, at e = -13,
     * which is 1/8 of the 16-bit LSB
     */
    for (p = 0; p < 128; p++)
        in[p] = p == 0 ? cond_word(1, 0) : 0;
    if (mqr_model_fft_sparse(0, 0, in, out_re, out_im) != -13) {
        printf("fft impulse: exponent\n");
        failures++;
    }
    for (p = 0; p < 128; p++)
        if (out_re[p] != 65536 || out_im[p] != 0) {
            printf("fft impulse: bin %d (%d, %d), expected (65536, 0)\n", p, out_re[p], out_im[p]);
            failures++;
            break;
        }
    printf("fft sparse symbols: %d failures\n", failures);
    return failures;
}

static int check_levels(void)
{
    static const int expect_64[8] = {3, 1, 5, 7, -3, -1, -5, -7};
    int failures = 0;
    int code;

    for (code = 0; code < 8; code++) {
        int c[3];

        c[0] = (code >> 2) & 1;
        c[1] = (code >> 1) & 1;
        c[2] = code & 1;
        if (mqr_model_level(3, c) != expect_64[code]) {
            printf("64qam level of code %d: %d, expected %d\n", code, mqr_model_level(3, c),
                   expect_64[code]);
            failures++;
        }
    }
    return failures;
}

/* llrs worked by hand from the demapper's steps at llr scale 16, unused bytes
   zero. qpsk: x = 1 gives y = 1 and delta = 4, and sinr 64 gives w = 128, so
   the products +512 and -512 round to 0 and take their signs. sinr 4096 gives
   w = 8192 and products of -32768 and +32768 at the rounding edges.
   16qam: x = 0, 1 and -1 give y = 0, 2 and -2, sinr 4 gives w = 2 and sinr 1
   gives w = 0. At y = -2 the deltas are -8 and 2040.
   64qam: x = -1 gives y = -3, sinr 16 gives w = 2. At y = 0 the deltas are 0,
   6144 and -2048, at y = -3 they are -12, 6120 and -2036.
   256qam: x = 1 gives y = 7, sinr 672 gives w = 16. At y = 0 the deltas are
   0, 20480, -6144 and -2048, the last giving a product of exactly -32768, and
   at y = 7 they are 28, 20368, -6088 and -2020.
   y = 0 leaves the delta of the sign bit at 0, so its llr stays 0. */
static int check_demap(void)
{
    static const struct {
        int mod, x_i, x_q, sinr;
        int llr[8];
    } cases[] = {
        {0, 1, -1, 64, {1, -1}},
        {0, -1, 1, 64, {-1, 1}},
        {0, 0, -1, 64, {0, -1}},
        {0, 1, -1, 0, {0, 0}},
        {0, -1, 1, 4096, {-1, 1}},
        {0, 512, -512, 64, {3, -3}},
        {1, 0, -1, 4, {0, -1, 1, 1}},
        {1, 1, -1, 4, {1, -1, 1, 1}},
        {1, 0, -1, 1, {0, 0, 0, 0}},
        {2, 0, -1, 16, {0, -1, 1, 1, -1, -1}},
        {3, 0, 1, 672, {0, 1, 5, 5, -1, -1, -1, -1}},
    };
    static const char *names[4] = {"qpsk", "16qam", "64qam", "256qam"};
    int failures = 0;
    unsigned int n;
    int i;

    for (n = 0; n < sizeof cases / sizeof cases[0]; n++) {
        int8_t llr[8];
        int wrong = 0;

        mqr_model_demap_layer(cases[n].mod, cases[n].x_i, cases[n].x_q, cases[n].sinr, 16, llr);
        for (i = 0; i < 8; i++)
            wrong |= llr[i] != cases[n].llr[i];
        if (wrong) {
            printf("demap %s (%d, %d) sinr %d: llrs", names[cases[n].mod], cases[n].x_i, cases[n].x_q,
                   cases[n].sinr);
            for (i = 0; i < 8; i++)
                printf(" %d", llr[i]);
            printf(", expected");
            for (i = 0; i < 8; i++)
                printf(" %d", cases[n].llr[i]);
            printf("\n");
            failures++;
        }
    }
    printf("demap: %d cases, %d failures\n", (int)(sizeof cases / sizeof cases[0]), failures);
    return failures;
}

/* a clean pss of root 1 every half-frame, two antennas */
static int check_pss(void)
{
    enum { instants = 9600 * 4 + 3000, antennas = 2, origin = 4321 };
    static unsigned int samples[instants * antennas];
    static unsigned int times[instants];
    int taps_i[128], taps_q[128];
    mqr_pss_cand_t cand[8];
    unsigned expect_time = (unsigned)((origin + 16 * 1000) % 153600);
    int found, i, a;

    mqr_model_pss_replica(1, 1, taps_i, taps_q);
    for (i = 0; i < instants; i++) {
        int pos = (i - 1000) % 9600;

        times[i] = (unsigned)((((origin + 16 * i) / 307200) << 19) | ((origin + 16 * i) % 307200));
        for (a = 0; a < antennas; a++) {
            int xi = (int)(rng() % 2001) - 1000;
            int xq = (int)(rng() % 2001) - 1000;

            /* the conjugate of the replica is the pss itself */
            if (i >= 1000 && pos < 128) {
                xi += 60 * taps_i[pos];
                xq -= 60 * taps_q[pos];
            }
            samples[i * antennas + a] = (unsigned)(xi & 0xffff) | ((unsigned)(xq & 0xffff) << 16);
        }
    }
    found = mqr_pss_search(antennas, instants, samples, times, 200, 2, 32, cand);
    printf("pss search: %d candidates\n", found);
    for (i = 0; i < found; i++)
        printf("pss cand %d: root %d time %u fhyp %d metric %u\n", i, cand[i].root, cand[i].time,
               cand[i].fhyp, cand[i].metric);
    if (found < 1 || cand[0].root != 1 || cand[0].fhyp != 1 || cand[0].time != expect_time) {
        printf("pss search failed, expected root 1 time %u\n", expect_time);
        return 1;
    }
    return 0;
}

/* interpolator and equalizer constants against their tabulated values */
static int check_tables(void)
{
    /* gamma = round(2^24 alpha / sqrt(2)) as the interpolator's specification tabulates it */
    static const int alpha[16][8] = {
        {5945726, 5318019, 4605540, 3760407, 6647524, 5945726, 5149150, 4204263},
        {6850226, 6127028, 5306162, 4332463, 7658785, 6850226, 5932470, 4843841},
        {8398561, 7511902, 6505498, 5311717, 9389877, 8398561, 7273367, 5938680},
        {9676201, 8654658, 7495153, 6119767, 10818322, 9676201, 8379836, 6842108},
        {11863283, 10610843, 9189260, 7502999, 13263554, 11863283, 10273905, 8388608},
        {13310823, 11905562, 10310519, 8418503, 14881952, 13310823, 11527511, 9412173},
        {14934989, 13358260, 11568592, 9445716, 16697825, 14934989, 12934080, 10560632},
        {16757333, 14988214, 12980174, 10598268, 18735268, 16757333, 14512276, 11849224},
        {8408526, 7520815, 6513217, 5318019, 9401018, 8408526, 7281998, 5945726},
        {9687682, 8664927, 7504047, 6127028, 10831158, 9687682, 8389779, 6850226},
        {11877359, 10623433, 9200163, 7511902, 13279291, 11877359, 10286095, 8398561},
        {13684215, 12239534, 10599748, 8654658, 15299418, 13684215, 11850878, 9676201},
        {16777216, 15005998, 12995576, 10610843, 18757498, 16777216, 14529495, 11863283},
        {18824346, 16837007, 14581276, 11905562, 21046259, 18824346, 16302362, 13310823},
        {21121264, 18891432, 16360460, 13358260, 23614291, 21121264, 18291551, 14934989},
        {23698447, 21196536, 18356738, 14988214, 26495670, 23698447, 20523458, 16757333}};
    static const double pa_db[8] = {-6.0, -4.77, -3.0, -1.77, 0.0, 1.0, 2.0, 3.0};
    static const double one_port[4] = {1.0, 0.8, 0.6, 0.4};
    int failures = 0;
    int t, row, col, x;
    double worst = 0.0;

    /* w1 = round(2^24 t / d), none of them near a half */
    for (t = -5; t <= 11; t++) {
        int want = (int)floor(16777216.0 * t / 6.0 + 0.5);

        if (mqr_model_interp_weight(t, 6) != want) {
            printf("w1(t=%d, d=6) = %d, expected %d\n", t, mqr_model_interp_weight(t, 6), want);
            failures++;
        }
    }
    for (t = 0; t <= 6; t++) {
        int want = (int)floor(16777216.0 * t / 7.0 + 0.5);

        if (mqr_model_interp_weight(t, 7) != want) {
            printf("w1(t=%d, d=7) = %d, expected %d\n", t, mqr_model_interp_weight(t, 7), want);
            failures++;
        }
    }
    if (mqr_model_interp_weight(11, 6) != 30758229 || mqr_model_interp_weight(-5, 6) != -13981013) {
        printf("w1 ends %d %d, expected 30758229 -13981013\n", mqr_model_interp_weight(11, 6),
               mqr_model_interp_weight(-5, 6));
        failures++;
    }

    /* columns: ratio 1, one port pb 1..3, two or four ports pb 0..3 */
    for (row = 0; row < 16; row++) {
        int pa = row & 7;
        int four_port_txdiv = row >= 8;

        for (col = 0; col < 8; col++) {
            int ports_code = col == 0 ? 0 : col < 4 ? 0 : 1;
            int pb = col == 0 ? 0 : col < 4 ? col : col - 4;
            int crs_symbol = col != 0;
            int value;

            if (four_port_txdiv)
                ports_code = col < 4 && col != 0 ? -1 : 2;
            if (ports_code < 0)
                value = (int)floor(16777216.0 * sqrt(pow(10.0, pa_db[pa] / 10.0) * one_port[pb]) + 0.5);
            else
                value = mqr_model_interp_amplitude(pa, pb, ports_code,
                                                   four_port_txdiv ? MQR_SCHEME_TXDIV : MQR_SCHEME_SINGLE,
                                                   crs_symbol);
            if (value != alpha[row][col]) {
                printf("gamma(pa=%d, g=%d, column %d) = %d, table %d\n", pa, four_port_txdiv + 1, col,
                       value, alpha[row][col]);
                failures++;
            }
        }
    }

    if (mqr_model_eq_recip_table(0) != 130816 || mqr_model_eq_recip_table(255) != 65600) {
        printf("reciprocal table ends %d %d\n", mqr_model_eq_recip_table(0), mqr_model_eq_recip_table(255));
        failures++;
    }
    for (x = 32768; x < 65536; x++) {
        double err = fabs((double)mqr_model_eq_recip(x) - 4294967296.0 / x);

        if (err > worst)
            worst = err;
    }
    printf("reciprocal worst error %.3f\n", worst);
    if (worst > 1.07)
        failures++;

    /* recip20 within -2.68 and +0.50 of 2^40 / x */
    {
        double low = 0.0, high = 0.0;

        for (x = 1 << 19; x < 1 << 20; x++) {
            double err = (double)mqr_model_eq_recip20(x) - 1099511627776.0 / x;

            low = fmin(low, err);
            high = fmax(high, err);
        }
        printf("recip20 error from %.3f to %.3f\n", low, high);
        if (low < -2.68 || high > 0.50)
            failures++;
    }
    return failures;
}

/* the tracking cordic against atan2 */
static int check_cordic(void)
{
    int failures = 0;
    double worst = 0.0;
    int trial;

    for (trial = 0; trial < 2000; trial++) {
        int32_t x = (int32_t)(rng() % 16777216u) - 8388608;
        int32_t y = (int32_t)(rng() % 16777216u) - 8388608;
        double ref, err;

        if (trial < 4) {
            x = trial & 1 ? -8388608 : 8388607;
            y = trial & 2 ? -8388608 : 8388607;
        }
        ref = atan2((double)y, (double)x) / (2.0 * M_PI) * 65536.0;
        err = fabs(remainder((double)mqr_model_trk_angle(x, y) - ref, 65536.0));
        if (err > worst)
            worst = err;
    }
    printf("cordic worst error %.2f units of 2^-16 turn\n", worst);
    /* fourteen rounded steps and the last residual angle */
    if (worst > 9.0)
        failures++;
    return failures;
}

/*
 * front end by hand: at unit gain (4096) the product is y 2^12, so the conditioned word is 8y and
 * the search word y. A gain of 1792 on y = 1 and -1 gives 3.5 and -3.5 conditioned LSB, which
 * round half up to 4 and -3, and 0.4375 search LSB. -32768 at gain 65535 and 32767 at gain 8192
 * clip both words. DC shift 4 with acc = 100 2^16: dc = 100, y = 900 and acc moves by
 * (1000 2^16 - acc) >> 4 = 3686400. A fill sample leaves 0 and keeps acc.
 */
static int check_frontend(void)
{
    static const struct {
        int x, fill, shift, gain, acc;
        int out, search, acc_after;
    } cases[] = {
        {1000, 0, 0, 4096, 0, 8000, 1000, 0},
        {-32768, 0, 0, 4096, 0, -262144, -32768, 0},
        {1, 0, 0, 1792, 0, 4, 0, 0},
        {-1, 0, 0, 1792, 0, -3, 0, 0},
        {-32768, 0, 0, 65535, 0, -262144, -32768, 0},
        {32767, 0, 0, 8192, 0, 262143, 32767, 0},
        {1000, 0, 4, 4096, 6553600, 7200, 900, 10240000},
        {1000, 1, 4, 4096, 6553600, 0, 0, 6553600},
        {1000, 0, 0, 4096, 6553600, 8000, 1000, 0},
    };
    int failures = 0;
    unsigned i;

    for (i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        int32_t acc = cases[i].acc;
        int search;
        int out = mqr_model_fe_condition(cases[i].x, cases[i].fill, cases[i].shift, cases[i].gain, &acc, &search);

        if (out != cases[i].out || search != cases[i].search || acc != cases[i].acc_after) {
            printf("front end case %u: out %d, search %d, acc %d, expected %d, %d, %d\n", i, out, search, acc,
                   cases[i].out, cases[i].search, cases[i].acc_after);
            failures++;
        }
    }
    printf("front end: %d failures\n", failures);
    return failures;
}

/*
 * derotator tables by hand: F[m] = 2^30 sin(2 pi (2m - 15) / 2^17) is -772077.74, -51471.85,
 * 51471.85 and 772077.74 for m = 0, 7, 8 and 15, E[m] = 2^30 (1 - cos) is 277.58 and 1.23, and
 * H[m] = 2^20 (pi / 2) sin is -1184.35, -78.96, 78.96 and 1184.35. Tc[0], Ts[0] are 2^24 cos and
 * sin of 2 pi 0.5 / 4096, 16777211.07 and 12867.96, and Tc[511], Ts[511] those of
 * 2 pi 511.5 / 4096, 11872378.74 and 11854180.69.
 *
 * cosine and sine at phi = 0 worked through: C = 16777211, S = 12868, m = 0 and u = -32768 give
 * R = floor(-51471.5) = -51472, G = floor(37.5) = 37, so Fc = -823550 and Ec = 315. With
 * Ch = 262143 and Sh = 201 the cosine is 33554422 - floor(-9.39) = 2^25 and the sine is
 * 25736 - floor(25736.35) = 0. The other words are 2^25 cos and sin of 2 pi phi / 2^32: 1608.50
 * and 3216.94 for phi[15:0] = 2^15 and 2^16 - 1 at p = 0, (30260947.68, 14497411.91) and
 * (30259557.64, 14500313.03) at 0x12340000 and 0x1234ffff, (-33554432.00, 0.05) at 0x7fffffff,
 * and (27729451.34, -18893846.49) at 0xe7a18000.
 *
 * rotations y = x e^(-j 2 pi phi / 2^32) at phi[15:0] = 0, 2^15 and 2^16 - 1 of several coarse
 * angles, against the exact (262143, 0), (262143, -12.566) and (262143.0, -25.132) at p = 0, the
 * exact quarter turn, (-262156.57, -262130.43), which clips in I, (-100019.17, -199990.41),
 * (68581.83, -88297.98), (68577.59, -88301.27) and (68573.36, -88304.56) at p = 0x1234, the exact
 * three quarters, (-250014.38, -149976.03), (-199981.82, -200018.17), (-200001.0, -199999.0),
 * (12790.34, 247257.78) and (12814.05, 247256.55) at p = 0x2345, (259450.44, 33696.74),
 * (262143.0, 262143.0) and (234105.22, -124330.42).
 */
static int check_oscillator(void)
{
    static const int fine[4][4] = {
        {0, -772078, 278, -1184}, {7, -51472, 1, -79}, {8, 51472, 1, 79}, {15, 772078, 278, 1184}};
    static const int coarse[2][3] = {{0, 16777211, 12868}, {511, 11872379, 11854181}};
    static const struct {
        uint32_t phase;
        int32_t cosine, sine;
    } words[] = {
        {0x00000000u, 33554432, 0},        {0x00008000u, 33554432, 1609},
        {0x0000ffffu, 33554432, 3217},     {0x12340000u, 30260948, 14497412},
        {0x1234ffffu, 30259558, 14500313}, {0x7fffffffu, -33554432, 0},
        {0xe7a18000u, 27729451, -18893846},
    };
    static const struct {
        uint32_t phase;
        int xi, xq, yi, yq;
    } rotations[] = {
        {0x00000000u, 262143, 0, 262143, 0},
        {0x00008000u, 262143, 0, 262143, -13},
        {0x0000ffffu, 262143, 0, 262143, -25},
        {0x40000000u, 262143, -262144, -262144, -262143},
        {0x40008000u, 262143, -262144, -262144, -262130},
        {0x4000ffffu, 200000, -100000, -100019, -199990},
        {0x12340000u, 100000, -50000, 68582, -88298},
        {0x12348000u, 100000, -50000, 68578, -88301},
        {0x1234ffffu, 100000, -50000, 68573, -88305},
        {0xc0000000u, -7, 3, -3, -7},
        {0xc000ffffu, -150000, 250000, -250014, -149976},
        {0x7fff0000u, 200001, 199999, -199982, -200018},
        {0x7fffffffu, 200001, 199999, -200001, -199999},
        {0x23450000u, -180000, 170000, 12790, 247258},
        {0x2345ffffu, -180000, 170000, 12814, 247257},
        {0x9abcdef0u, -185000, -185000, 259450, 33697},
        {0xffffffffu, 262143, 262143, 262143, 262143},
        {0xe7a18000u, 123457, -234567, 234105, -124330},
    };
    int failures = 0, inside = 0;
    double worst = 0.0, sum = 0.0, worst_sample = 0.0;
    unsigned i;
    int trial, k;

    for (i = 0; i < 4; i++) {
        int f, e, h;

        mqr_model_trk_fine(fine[i][0], &f, &e, &h);
        if (f != fine[i][1] || e != fine[i][2] || h != fine[i][3]) {
            printf("derotator F[%d], E[%d], H[%d] = %d, %d, %d, expected %d, %d, %d\n", fine[i][0], fine[i][0],
                   fine[i][0], f, e, h, fine[i][1], fine[i][2], fine[i][3]);
            failures++;
        }
    }
    for (i = 0; i < 2; i++) {
        int tc, ts;

        mqr_model_trk_coarse(coarse[i][0], &tc, &ts);
        if (tc != coarse[i][1] || ts != coarse[i][2]) {
            printf("derotator Tc[%d], Ts[%d] = %d, %d, expected %d, %d\n", coarse[i][0], coarse[i][0], tc, ts,
                   coarse[i][1], coarse[i][2]);
            failures++;
        }
    }
    for (i = 0; i < sizeof words / sizeof words[0]; i++) {
        int32_t c, s;

        mqr_model_trk_cos_sin(words[i].phase, &c, &s);
        if (c != words[i].cosine || s != words[i].sine) {
            printf("derotator cosine and sine at %08x: %d, %d, expected %d, %d\n", words[i].phase, c, s,
                   words[i].cosine, words[i].sine);
            failures++;
        }
    }
    for (i = 0; i < sizeof rotations / sizeof rotations[0]; i++) {
        int yi, yq;

        mqr_model_trk_rotate(rotations[i].phase, rotations[i].xi, rotations[i].xq, &yi, &yq);
        if (yi != rotations[i].yi || yq != rotations[i].yq) {
            printf("derotator phase %08x (%d, %d): (%d, %d), expected (%d, %d)\n", rotations[i].phase,
                   rotations[i].xi, rotations[i].xq, yi, yq, rotations[i].yi, rotations[i].yq);
            failures++;
        }
    }

    /* every 16-bit phase at three residues and five random ones, against the whole phase */
    for (trial = 0; trial < 65536; trial++)
        for (k = 0; k < 8; k++) {
            uint32_t low = k == 0 ? 0u : k == 1 ? 0x8000u : k == 2 ? 0xffffu : rng() & 0xffffu;
            uint32_t phase = ((uint32_t)trial << 16) | low;
            double angle = 2.0 * M_PI * (double)phase / 4294967296.0;
            int32_t c, s;
            double error;

            mqr_model_trk_cos_sin(phase, &c, &s);
            error = hypot(c / 33554432.0 - cos(angle), s / 33554432.0 - sin(angle));
            if (error > worst)
                worst = error;
            sum += error * error;
        }

    /* full-scale samples at random 32-bit phases, rounded once */
    for (trial = 0; trial < 200000; trial++) {
        uint32_t phase = rng();
        double angle = 2.0 * M_PI * (double)phase / 4294967296.0;
        int xi = cond_random(0), xq = cond_random(0);
        double ei = xi * cos(angle) + xq * sin(angle), eq = xq * cos(angle) - xi * sin(angle);
        int yi, yq;

        if (fabs(ei) > 262143.0 || fabs(eq) > 262143.0)
            continue;
        inside++;
        mqr_model_trk_rotate(phase, xi, xq, &yi, &yq);
        if (fabs(yi - ei) > worst_sample)
            worst_sample = fabs(yi - ei);
        if (fabs(yq - eq) > worst_sample)
            worst_sample = fabs(yq - eq);
    }
    printf("derotator cosine and sine %.2e worst, %.2e rms from the exact values at the whole phase; "
           "%d rotated samples %.3f lsb worst from the exact rotation\n",
           worst, sqrt(sum / (65536.0 * 8.0)), inside, worst_sample);
    /* the tracking specification's 6.3e-8 and 2.7e-8, and half an lsb with its 0.023 */
    if (worst > 6.35e-8 || sqrt(sum / (65536.0 * 8.0)) > 2.75e-8 || worst_sample > 0.523)
        failures++;
    return failures;
}

/* time-domain pss of one root in double precision */
static void pss_time(int nid2, double *re, double *im)
{
    static const int zc_roots[3] = {25, 29, 34};
    int u = zc_roots[nid2];
    int m, n;

    for (m = 0; m < 128; m++) {
        re[m] = im[m] = 0.0;
        for (n = 0; n < 62; n++) {
            int k = n <= 30 ? n - 31 : n - 30;
            double zc = n <= 30 ? -M_PI * u * n * (n + 1) / 63.0 : -M_PI * u * (n + 1) * (n + 2) / 63.0;
            double phase = zc + 2.0 * M_PI * k * m / 128.0;

            re[m] += cos(phase);
            im[m] += sin(phase);
        }
    }
}

/* sss fine frequency estimate of pss windows with a known offset */
static int check_sss_freq_est(void)
{
    enum { antennas = 2 };
    static const double offsets[] = {-9000.0, -6200.0, -4000.0, -2600.0, -700.0, 0.0,
                                     1100.0,  3000.0,  4500.0,  6900.0,  9000.0};
    const double tolerance = 16.0 / 4096.0;
    static unsigned int window[antennas * 128];
    double p_re[128], p_im[128];
    int failures = 0;
    int nid2, t, a, m;

    for (nid2 = 0; nid2 < 3; nid2++) {
        pss_time(nid2, p_re, p_im);
        for (t = 0; t < (int)(sizeof offsets / sizeof offsets[0]); t++) {
            double f = offsets[t];
            double v_re = 0.0, v_im = 0.0, z_ref, e_ref;
            int e, e_low, e_high;

            for (a = 0; a < antennas; a++) {
                double gain = a ? 160.0 : 70.0;
                double common = 2.0 * M_PI * (0.13 + 0.41 * a + 0.2 * nid2);
                double h_re[2] = {0.0, 0.0}, h_im[2] = {0.0, 0.0};

                for (m = 0; m < 128; m++) {
                    double phase = common + 2.0 * M_PI * f * m / 1.92e6;
                    double xr = gain * (p_re[m] * cos(phase) - p_im[m] * sin(phase)) + (int)(rng() % 201) - 100;
                    double xi = gain * (p_re[m] * sin(phase) + p_im[m] * cos(phase)) + (int)(rng() % 201) - 100;
                    int vr = (int)lrint(xr), vi = (int)lrint(xi);

                    window[a * 128 + m] = (unsigned)(vr & 0xffff) | ((unsigned)(vi & 0xffff) << 16);

                    /* reference half sums against the exact pss */
                    h_re[m / 64] += vr * p_re[m] + vi * p_im[m];
                    h_im[m / 64] += vi * p_re[m] - vr * p_im[m];
                }
                v_re += h_re[1] * h_re[0] + h_im[1] * h_im[0];
                v_im += h_im[1] * h_re[0] - h_re[1] * h_im[0];
            }
            z_ref = atan2(v_im, v_re) / (2.0 * M_PI) * 65536.0;
            e_ref = z_ref / 4096.0;
            e = mqr_model_sss_freq_est(antennas, nid2, window);
            printf("sss freq est root %d offset %+6.0f Hz: nominal %+.3f, reference %+.3f, e %+d\n", nid2, f,
                   f / 1875.0, e_ref, e);

            /* rounding to eighths, widened by the cordic and replica error */
            e_low = (int)floor(e_ref + 0.5 - tolerance);
            e_high = (int)floor(e_ref + 0.5 + tolerance);
            e_low = e_low < -4 ? -4 : e_low > 4 ? 4 : e_low;
            e_high = e_high < -4 ? -4 : e_high > 4 ? 4 : e_high;
            if (e < e_low || e > e_high) {
                printf("sss freq est outside the rounding of the reference\n");
                failures++;
            }
        }
    }
    return failures;
}

/* a clean fdd cell, normal cp, two antennas with different gains */
static int check_sss(double offset, int fhyp)
{
    enum { frame = 19200, instants = 3 * frame, antennas = 2, origin = 77777 };
    static unsigned int samples[instants * antennas];
    static unsigned int times[instants];
    static double pss_re[128], pss_im[128], sss_re[2][128], sss_im[2][128];
    static const int zc_roots[3] = {25, 29, 34};
    const int cell_id = 3 * 117 + 2;
    const int nid2 = cell_id % 3;
    int d[2][62];
    mqr_pss_cand_t cand;
    mqr_sss_result_t result;
    unsigned expect_time = origin % 307200;
    int i, a, n, m, h;

    for (h = 0; h < 2; h++)
        mqr_model_sss_sequence(cell_id / 3, nid2, h, d[h]);
    for (m = 0; m < 128; m++) {
        pss_re[m] = pss_im[m] = 0.0;
        for (h = 0; h < 2; h++)
            sss_re[h][m] = sss_im[h][m] = 0.0;
        for (n = 0; n < 62; n++) {
            int k = n <= 30 ? n - 31 : n - 30;
            int u = zc_roots[nid2];
            double zc = n <= 30 ? -M_PI * u * n * (n + 1) / 63.0 : -M_PI * u * (n + 1) * (n + 2) / 63.0;
            double phase = 2.0 * M_PI * k * m / 128.0;

            pss_re[m] += cos(zc + phase);
            pss_im[m] += sin(zc + phase);
            for (h = 0; h < 2; h++) {
                sss_re[h][m] += d[h][n] * cos(phase);
                sss_im[h][m] += d[h][n] * sin(phase);
            }
        }
    }

    for (i = 0; i < instants; i++) {
        int pos = i % frame;
        int half = pos >= frame / 2;
        int in_half = pos % (frame / 2);
        long t = origin + 16L * i;

        times[i] = (unsigned)(((t / 307200) << 19) | (t % 307200));
        for (a = 0; a < antennas; a++) {
            double gain = a ? 150.0 : 90.0;
            double xr = (double)((int)(rng() % 401) - 200);
            double xi = (double)((int)(rng() % 401) - 200);
            int vr, vi;

            if (in_half >= 832 && in_half < 960) {
                xr += gain * pss_re[in_half - 832];
                xi += gain * pss_im[in_half - 832];
            }
            if (in_half >= 695 && in_half < 823) {
                xr += gain * sss_re[half][in_half - 695];
                xi += gain * sss_im[half][in_half - 695];
            }
            if (offset != 0.0) {
                double phase = 2.0 * M_PI * offset * i / 1.92e6;
                double yr = xr * cos(phase) - xi * sin(phase);

                xi = xr * sin(phase) + xi * cos(phase);
                xr = yr;
            }
            vr = (int)lrint(xr);
            vi = (int)lrint(xi);
            samples[i * antennas + a] = (unsigned)(vr & 0xffff) | ((unsigned)(vi & 0xffff) << 16);
        }
    }

    cand.root = nid2;
    cand.fhyp = fhyp;
    cand.metric = 1;
    cand.time = (unsigned)((origin + 16L * 832) % 153600);
    mqr_sss_detect(antennas, 0, 2, instants, samples, times, 100, 1, &cand, &result);
    printf("sss at %+.0f Hz fhyp %d: found %d cell %d frame time %u cp %d metric %u\n", offset, fhyp, result.found, result.cell_id,
           result.frame_time, result.cp_ext, result.metric);
    if (result.found != 1 || result.cell_id != cell_id || result.frame_time != expect_time ||
        result.cp_ext != 0) {
        printf("sss detection failed, expected cell %d frame time %u\n", cell_id, expect_time);
        return 1;
    }
    return 0;
}

/* tracking loops: constants from their definitions, error detectors, loop steps and closed loops */
static int check_trk_loops(void)
{
    static const int starts[14] = {0, 2208, 4400, 6592, 8784, 10976, 13168, 15360, 17568, 19760, 21952, 24144,
                                   26336, 28528};
    static const int crs[4] = {0, 4, 7, 11};
    int failures = 0;
    int k, nsize, trial;

    /* frequency gains from the distance between useful parts */
    for (k = 1; k < 4; k++) {
        int a = crs[k - 1], b = crs[k];
        int delta = starts[b] + (b == 7 ? 160 : 144) - starts[a] - (a == 0 || a == 7 ? 160 : 144);
        int kf = (int)floor(268435456.0 / delta + 0.5);

        if (mqr_model_trk_freq_gain(0, b) != kf) {
            printf("trk: Kf of symbol %d is %d, expected %d\n", b, mqr_model_trk_freq_gain(0, b), kf);
            failures++;
        }
    }
    if (mqr_model_trk_freq_gain(0, 0) != 0 || mqr_model_trk_freq_gain(1, 0) != 0 ||
        mqr_model_trk_freq_gain(1, 6) != (int)floor(268435456.0 / 7680.0 + 0.5)) {
        printf("trk: Kf of symbol 0 or of extended cp\n");
        failures++;
    }

    /* one sample late gives 256, a word offset f gives about f */
    for (nsize = 0; nsize < 5; nsize++) {
        int n = 128 << nsize;
        int beta = (int)lrint(-6.0 * 65536.0 / n);
        int et = mqr_model_trk_time_error(beta, nsize);
        int kt = (int)floor(4096.0 * n / 1536.0 + 0.5);
        int big = mqr_model_trk_time_error(-32768, nsize);

        if (et < 255 || et > 257) {
            printf("trk: one sample late at N = %d gives et %d\n", n, et);
            failures++;
        }
        if (big != (int)fmin(32767.0, floor((32768.0 * kt + 2048.0) / 4096.0))) {
            printf("trk: et of beta -32768 at N = %d is %d\n", n, big);
            failures++;
        }
    }
    for (trial = 0; trial < 200; trial++) {
        int f = (int)(rng() % 60000) - 30000;
        int alpha = (int)lrint(f * 8768.0 / 65536.0);
        int ef = mqr_model_trk_freq_error(alpha, 0, 11);

        if (abs(ef - f) > 6) {
            printf("trk: word %d gives ef %d\n", f, ef);
            failures++;
            break;
        }
    }

    /* statistics: 20-bit parts sign-extended, then the angle */
    for (trial = 0; trial < 200; trial++) {
        double angle = (rng() % 65536) * 2.0 * M_PI / 65536.0;
        double amp = 1000.0 + rng() % 500000;
        int32_t x = (int32_t)lrint(amp * cos(angle)), y = (int32_t)lrint(amp * sin(angle));
        uint64_t stat = ((uint64_t)(y & 0xfffff) << 20) | (uint64_t)(x & 0xfffff);
        double err = fabs(remainder(mqr_model_trk_stat_angle(stat) - angle / (2.0 * M_PI) * 65536.0, 65536.0));

        if (err > 9.0) {
            printf("trk: statistic (%d, %d) angle error %.1f\n", x, y, err);
            failures++;
            break;
        }
    }

    /* acquisition: pairs 2048 Ts apart at a known offset, smallest shift */
    for (trial = 0; trial < 20; trial++) {
        double hz = ((int)(rng() % 14000) - 7000) * 1.0;
        int64_t re = 0, im = 0;
        int word = (int)lrint(hz * 4294967296.0 / 30.72e6);
        int cfo, s, i;

        for (i = 0; i < 128 * 13 * 4; i++) {
            double a = (rng() % 65536) * 2.0 * M_PI / 65536.0;
            double b = a + 2.0 * M_PI * hz * 2048.0 / 30.72e6;
            uint32_t first = (uint32_t)(uint16_t)lrint(30000.0 * cos(a)) |
                             (uint32_t)(uint16_t)lrint(30000.0 * sin(a)) << 16;
            uint32_t second = (uint32_t)(uint16_t)lrint(30000.0 * cos(b)) |
                              (uint32_t)(uint16_t)lrint(30000.0 * sin(b)) << 16;

            mqr_model_trk_corr(&re, &im, second, first);
        }
        s = mqr_model_trk_acq_shift(re, im);
        if ((re >> s) < -8388608 || (re >> s) > 8388607 || (im >> s) < -8388608 || (im >> s) > 8388607 ||
            (s > 0 && (re >> (s - 1)) >= -8388608 && (re >> (s - 1)) <= 8388607 && (im >> (s - 1)) >= -8388608 &&
             (im >> (s - 1)) <= 8388607)) {
            printf("trk: acquisition shift %d for (%lld, %lld)\n", s, (long long)re, (long long)im);
            failures++;
        }
        cfo = mqr_model_trk_cfo(mqr_model_trk_acq_angle(re, im));
        /* nine cordic units of 32 words */
        if (abs(cfo - word) > 9 * 32) {
            printf("trk: %.0f Hz acquired as word %d, expected %d\n", hz, cfo, word);
            failures++;
        }
    }

    /* single steps: the first error as reference, thresholds, gains off, saturation */
    {
        mqr_trk_loop_t loop = {0, 0, 0, 0, 0, 0, 0};
        int slip = mqr_model_trk_loop_update(&loop, 0, 1000, 0, 0x0000);

        if (slip != 0 || loop.e != 0 || loop.ref != 1000 || loop.tm != 0 || loop.rt != 0) {
            printf("trk: first update gives e %d ref %d slip %d\n", loop.e, loop.ref, slip);
            failures++;
        }
        loop.ref = 0;
        slip = mqr_model_trk_loop_update(&loop, 0, 1024, 0, 0xF2FF);

        if (slip != 1 || loop.tm != 0 || loop.rt != 0 || loop.rf != 0 || loop.cf != 0) {
            printf("trk: e 1024 >>> 2 gives slip %d tm %d\n", slip, loop.tm);
            failures++;
        }
        loop.tm = 0;
        slip = mqr_model_trk_loop_update(&loop, 0, 1020, 0, 0xF2FF);
        if (slip != 0 || loop.tm != 255) {
            printf("trk: u 255 gives slip %d tm %d\n", slip, loop.tm);
            failures++;
        }
        loop.tm = 0;
        slip = mqr_model_trk_loop_update(&loop, 0, -512, 1, 0xF0FF);
        if (slip != -1 || loop.tm != -512 || loop.e != -768) {
            printf("trk: slip 1 and et -512 give e %d slip %d tm %d\n", loop.e, slip, loop.tm);
            failures++;
        }
        loop.rf = 8388000;
        loop.cf = 8388000;
        loop.tm = 0;
        mqr_model_trk_loop_update(&loop, 300000, 0, 0, 0xFF00);
        if (loop.rf != 8388607 || loop.cf != 8388607) {
            printf("trk: saturation gives rf %d cf %d\n", loop.rf, loop.cf);
            failures++;
        }
        if (mqr_model_trk_freq_word(0x7fffff, 100, 100) != 8388607 ||
            mqr_model_trk_freq_word(0x800000, -1, 0) != -8388608 || mqr_model_trk_freq_word(0xfffff6, 4, 2) != -4) {
            printf("trk: frequency word sums\n");
            failures++;
        }
    }

    /* statistics taken after the acquisition correction, unless a window of
       their subframe up to their own symbol took a fill sample */
    if (mqr_model_trk_stat_taken(0, 0, 4) || !mqr_model_trk_stat_taken(1, 0, 0) ||
        !mqr_model_trk_stat_taken(1, 1u << 5, 4) || mqr_model_trk_stat_taken(1, 1u << 4, 4) ||
        mqr_model_trk_stat_taken(1, 1u << 0, 11) || !mqr_model_trk_stat_taken(1, 1u << 12, 11)) {
        printf("trk: statistics taken or dropped against the rule\n");
        failures++;
    }

    /* closed loops at the recommended gains: 20 ppm of timing drift over 40
       subframes, four updates a subframe, and a 500-word offset */
    {
        mqr_trk_loop_t loop = {0, 0, 0, 0, 0, 0, 0};
        int window = 0, sf_slip = 0, sf, u;
        double delay = 0.0;

        for (sf = 0; sf < 40; sf++) {
            sf_slip = 0;
            for (u = 0; u < 4; u++) {
                int offset = 500 - loop.cf;
                int alpha = (int)lrint(offset * 8768.0 / 65536.0);
                int et, slip;

                delay += 30720.0 / 4.0 * 20e-6;
                et = (int)lrint(256.0 * (delay - (window - sf_slip)));
                slip = mqr_model_trk_loop_update(&loop, u == 0 ? 0 : mqr_model_trk_freq_error(alpha, 0, 11), et,
                                                 sf_slip, 0x4162);
                window += slip;
                sf_slip += slip;
            }
        }
        printf("trk: closed loops, %d slips for %.2f samples of drift, cf %d for 500\n", window, delay, loop.cf);
        /* the integrator settles one step of the quantized error away, 18 words or 0.13 Hz */
        if (fabs(window - delay) > 1.0 || abs(loop.cf - 500) > 32)
            failures++;
    }
    return failures;
}

/* gaussian pair for the mmse channels */
static double gauss(void)
{
    double u1 = (rng() + 1.0) / 4294967297.0, u2 = rng() / 4294967296.0;

    return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

static int near_entry(const double *w_re, const double *w_im, int p, int l, double re, double im)
{
    return fabs(w_re[p * 4 + l] - re) < 1e-12 && fabs(w_im[p * 4 + l] - im) < 1e-12;
}

/* reference precoders: scaled unitary columns, and entries worked out by hand */
static int check_mmse_precoders(void)
{
    static const int cases[][3] = {{MQR_SCHEME_CLSM, 2, 1}, {MQR_SCHEME_CLSM, 2, 2}, {MQR_SCHEME_CLSM, 4, 1},
                                   {MQR_SCHEME_CLSM, 4, 2}, {MQR_SCHEME_CLSM, 4, 3}, {MQR_SCHEME_CLSM, 4, 4},
                                   {MQR_SCHEME_OLSM, 2, 2}, {MQR_SCHEME_OLSM, 4, 2}, {MQR_SCHEME_OLSM, 4, 3},
                                   {MQR_SCHEME_OLSM, 4, 4}};
    double w_re[16], w_im[16], h = 1.0 / sqrt(2.0);
    int failures = 0, bad = 0, near_half;
    unsigned c;
    int pmi, index, i, j, p;

    for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
        int scheme = cases[c][0], ports = cases[c][1], layers = cases[c][2];
        int pmis = scheme == MQR_SCHEME_OLSM ? 1 : ports == 4 ? 16 : layers == 1 ? 4 : 3;

        for (pmi = 0; pmi < pmis; pmi++)
            for (index = 0; index < 24; index++) {
                mqr_model_mmse_ref_precoder(scheme, ports, layers, pmi, index, w_re, w_im);
                for (i = 0; i < layers; i++)
                    for (j = 0; j < layers; j++) {
                        double re = 0.0, im = 0.0;

                        for (p = 0; p < ports; p++) {
                            re += w_re[p * 4 + i] * w_re[p * 4 + j] + w_im[p * 4 + i] * w_im[p * 4 + j];
                            im += w_re[p * 4 + i] * w_im[p * 4 + j] - w_im[p * 4 + i] * w_re[p * 4 + j];
                        }
                        if (fabs(re - (i == j ? 1.0 / layers : 0.0)) > 1e-12 || fabs(im) > 1e-12)
                            bad++;
                    }
            }
    }
    printf("mmse: reference precoders, %d columns off a scaled unitary set\n", bad);
    failures += bad != 0;

    /* table 6.3.4.2.3-1, index 1 of two layers, and index 3 of one layer */
    mqr_model_mmse_ref_precoder(MQR_SCHEME_CLSM, 2, 2, 1, 0, w_re, w_im);
    failures += !(near_entry(w_re, w_im, 0, 0, 0.5, 0) && near_entry(w_re, w_im, 0, 1, 0.5, 0) &&
                  near_entry(w_re, w_im, 1, 0, 0.5, 0) && near_entry(w_re, w_im, 1, 1, -0.5, 0));
    mqr_model_mmse_ref_precoder(MQR_SCHEME_CLSM, 2, 1, 3, 0, w_re, w_im);
    failures += !(near_entry(w_re, w_im, 0, 0, h, 0) && near_entry(w_re, w_im, 1, 0, 0, -h));
    /* four ports: W_0 column 1 is [1 1 1 1] / 2, W_15 column 1 is [1 -1 -1 -1] / 2 */
    mqr_model_mmse_ref_precoder(MQR_SCHEME_CLSM, 4, 1, 0, 0, w_re, w_im);
    for (p = 0; p < 4; p++)
        failures += !near_entry(w_re, w_im, p, 0, 0.5, 0);
    mqr_model_mmse_ref_precoder(MQR_SCHEME_CLSM, 4, 1, 15, 0, w_re, w_im);
    for (p = 0; p < 4; p++)
        failures += !near_entry(w_re, w_im, p, 0, p ? -0.5 : 0.5, 0);
    /* W_4 with two layers takes columns 1 and 4: entry (1, 4) is -conj(u_4) / 2 / sqrt(2) */
    mqr_model_mmse_ref_precoder(MQR_SCHEME_CLSM, 4, 2, 4, 0, w_re, w_im);
    failures += !(near_entry(w_re, w_im, 0, 1, -0.25, -0.25) &&
                  near_entry(w_re, w_im, 3, 1, h * (1.0 - 0.5 * (h * h + h * h)), 0));
    /* large-delay cdd on two ports: [1 1; 1 -1] / 2 on even i, [1 1; -1 1] / 2 on odd i */
    mqr_model_mmse_ref_precoder(MQR_SCHEME_OLSM, 2, 2, 0, 6, w_re, w_im);
    failures += !(near_entry(w_re, w_im, 0, 0, 0.5, 0) && near_entry(w_re, w_im, 0, 1, 0.5, 0) &&
                  near_entry(w_re, w_im, 1, 0, 0.5, 0) && near_entry(w_re, w_im, 1, 1, -0.5, 0));
    mqr_model_mmse_ref_precoder(MQR_SCHEME_OLSM, 2, 2, 0, 7, w_re, w_im);
    failures += !(near_entry(w_re, w_im, 0, 0, 0.5, 0) && near_entry(w_re, w_im, 0, 1, 0.5, 0) &&
                  near_entry(w_re, w_im, 1, 0, -0.5, 0) && near_entry(w_re, w_im, 1, 1, 0.5, 0));
    /* the model's table holds P/2 with 19 fraction bits and P = sqrt(ports) W: two-layer pmi 0 on two
       ports is codebook index 1, [1 1; 1 -1] / (2 sqrt(2)), one layer on two ports is [1 1] / 2, W_0
       column 1 on four is 1/2 */
    {
        int32_t p_re[16], p_im[16];

        mqr_model_mmse_precoder(MQR_SCHEME_CLSM, 2, 2, 0, 0, p_re, p_im);
        failures += !(p_re[0] == 185364 && p_re[1] == 185364 && p_re[4] == 185364 && p_re[5] == -185364);
        mqr_model_mmse_precoder(MQR_SCHEME_CLSM, 2, 2, 1, 0, p_re, p_im);
        failures += !(p_re[0] == 185364 && p_re[1] == 185364 && p_im[4] == 185364 && p_im[5] == -185364);
        mqr_model_mmse_precoder(MQR_SCHEME_CLSM, 2, 1, 0, 0, p_re, p_im);
        failures += !(p_re[0] == 262144 && p_re[4] == 262144 && p_im[0] == 0 && p_im[4] == 0);
        mqr_model_mmse_precoder(MQR_SCHEME_CLSM, 4, 1, 0, 0, p_re, p_im);
        for (p = 0; p < 4; p++)
            failures += p_re[p * 4] != 262144 || p_im[p * 4] != 0;
    }

    /* every port of every table entry sends unit power: the row power of 2 P/2 is 1, and no component
       lies near a half of the LSB, where the double precision could round it the wrong way */
    bad = 0;
    near_half = 0;
    for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
        int scheme = cases[c][0], ports = cases[c][1], layers = cases[c][2];
        int pmis = scheme == MQR_SCHEME_OLSM ? 1 : ports == 4 ? 16 : layers == 1 ? 4 : 2;
        int32_t p_re[16], p_im[16];

        for (pmi = 0; pmi < pmis; pmi++)
            for (index = 0; index < 24; index++) {
                mqr_model_mmse_precoder(scheme, ports, layers, pmi, index, p_re, p_im);
                mqr_model_mmse_ref_precoder(scheme, ports, layers,
                                            mqr_model_mmse_codebook_index(scheme, ports, layers, pmi), index, w_re,
                                            w_im);
                for (i = 0; i < 16; i++) {
                    double fr = w_re[i] * sqrt((double)ports) * 262144.0, fi = w_im[i] * sqrt((double)ports) * 262144.0;

                    if (fabs(fr - floor(fr) - 0.5) < 1e-6 || fabs(fi - floor(fi) - 0.5) < 1e-6)
                        near_half++;
                }
                for (p = 0; p < 4; p++) {
                    double power = 0.0;

                    for (i = 0; i < 4; i++)
                        power += ldexp((double)p_re[p * 4 + i] * p_re[p * 4 + i] +
                                           (double)p_im[p * 4 + i] * p_im[p * 4 + i], -36);
                    if (fabs(power - (p < ports ? 1.0 : 0.0)) > 1e-5)
                        bad++;
                }
            }
    }
    printf("mmse: precoder table, %d ports off unit power, %d components within 1e-6 of a half\n", bad,
           near_half);
    failures += bad != 0 || near_half != 0;
    printf("mmse: reference precoders, %d failures\n", failures);
    return failures;
}

/* reference solver: exact on noiseless channels, one-layer sinr |h|^2 / sigma2, singular flagged */
static int check_mmse_ref(void)
{
    double h_re[16], h_im[16], w_re[16], w_im[16], y_re[4], y_im[4], x_re[4], x_im[4], sinr[4];
    double sent_re[4], sent_im[4], worst = 0.0, worst_sinr = 0.0;
    int failures = 0, trial, a, p, l;

    for (trial = 0; trial < 2000; trial++) {
        int ports = trial % 2 ? 4 : 2;
        int layers = 1 + trial / 2 % ports;
        int scheme = layers > 1 && trial % 3 == 0 ? MQR_SCHEME_OLSM : MQR_SCHEME_CLSM;
        int pmi = ports == 4 ? (int)(rng() % 16) : layers == 1 ? (int)(rng() % 4) : (int)(rng() % 3);
        int index = (int)(rng() % 1200);
        double sigma2 = trial % 4 == 0 ? 0.0 : 0.01 + 0.1 * (rng() % 8);

        for (a = 0; a < 4; a++)
            for (p = 0; p < 4; p++) {
                h_re[a * 4 + p] = gauss() / sqrt(2.0);
                h_im[a * 4 + p] = gauss() / sqrt(2.0);
            }
        mqr_model_mmse_ref_precoder(scheme, ports, layers, pmi, index, w_re, w_im);
        for (l = 0; l < layers; l++) {
            sent_re[l] = (rng() % 2 ? 1.0 : -1.0) / sqrt(2.0);
            sent_im[l] = (rng() % 2 ? 1.0 : -1.0) / sqrt(2.0);
        }
        for (a = 0; a < 4; a++) {
            y_re[a] = y_im[a] = 0.0;
            for (p = 0; p < ports; p++)
                for (l = 0; l < layers; l++) {
                    double er = w_re[p * 4 + l] * sent_re[l] - w_im[p * 4 + l] * sent_im[l];
                    double ei = w_re[p * 4 + l] * sent_im[l] + w_im[p * 4 + l] * sent_re[l];

                    y_re[a] += h_re[a * 4 + p] * er - h_im[a * 4 + p] * ei;
                    y_im[a] += h_re[a * 4 + p] * ei + h_im[a * 4 + p] * er;
                }
        }
        if (mqr_model_mmse_ref(4, ports, layers, h_re, h_im, w_re, w_im, y_re, y_im, sigma2, x_re,
                               x_im, sinr) != 0) {
            failures++;
            continue;
        }
        if (sigma2 == 0.0) {
            for (l = 0; l < layers; l++) {
                double e = fmax(fabs(x_re[l] - sent_re[l]), fabs(x_im[l] - sent_im[l]));

                worst = fmax(worst, e);
            }
        } else if (layers == 1) {
            double energy = 0.0;

            for (a = 0; a < 4; a++) {
                double er = 0.0, ei = 0.0;

                for (p = 0; p < ports; p++) {
                    er += h_re[a * 4 + p] * w_re[p * 4] - h_im[a * 4 + p] * w_im[p * 4];
                    ei += h_re[a * 4 + p] * w_im[p * 4] + h_im[a * 4 + p] * w_re[p * 4];
                }
                energy += er * er + ei * ei;
            }
            worst_sinr = fmax(worst_sinr, fabs(sinr[0] / (energy / sigma2) - 1.0));
        }
    }
    printf("mmse: reference solver, noiseless worst error %.3g, one-layer sinr worst relative error %.3g\n",
           worst, worst_sinr);
    failures += worst > 1e-9 || worst_sinr > 1e-9;

    /* identical receive rows leave rank one: noiseless is singular, noisy is not */
    for (a = 0; a < 4; a++)
        for (p = 0; p < 4; p++) {
            h_re[a * 4 + p] = p == 0 ? 0.7 : 0.2 * p;
            h_im[a * 4 + p] = p == 1 ? -0.3 : 0.0;
        }
    mqr_model_mmse_ref_precoder(MQR_SCHEME_CLSM, 4, 2, 3, 0, w_re, w_im);
    for (a = 0; a < 4; a++)
        y_re[a] = y_im[a] = 0.5;
    failures += mqr_model_mmse_ref(4, 4, 2, h_re, h_im, w_re, w_im, y_re, y_im, 0.0, x_re, x_im, sinr) != -1;
    failures += mqr_model_mmse_ref(4, 4, 2, h_re, h_im, w_re, w_im, y_re, y_im, 0.05, x_re, x_im, sinr) != 0;
    printf("mmse: reference solver, %d failures\n", failures);
    return failures;
}

/* random n x n unitary matrix by gram-schmidt on gaussian columns, u[r * 4 + c] */
static void random_unitary(int n, double *u_re, double *u_im)
{
    int r, c, k;

    for (c = 0; c < n; c++) {
        double norm = 0.0;

        for (r = 0; r < n; r++) {
            u_re[r * 4 + c] = gauss();
            u_im[r * 4 + c] = gauss();
        }
        for (k = 0; k < c; k++) {
            double dr = 0.0, di = 0.0;

            for (r = 0; r < n; r++) {
                dr += u_re[r * 4 + k] * u_re[r * 4 + c] + u_im[r * 4 + k] * u_im[r * 4 + c];
                di += u_re[r * 4 + k] * u_im[r * 4 + c] - u_im[r * 4 + k] * u_re[r * 4 + c];
            }
            for (r = 0; r < n; r++) {
                u_re[r * 4 + c] -= dr * u_re[r * 4 + k] - di * u_im[r * 4 + k];
                u_im[r * 4 + c] -= dr * u_im[r * 4 + k] + di * u_re[r * 4 + k];
            }
        }
        for (r = 0; r < n; r++)
            norm += u_re[r * 4 + c] * u_re[r * 4 + c] + u_im[r * 4 + c] * u_im[r * 4 + c];
        for (r = 0; r < n; r++) {
            u_re[r * 4 + c] /= sqrt(norm);
            u_im[r * 4 + c] /= sqrt(norm);
        }
    }
}

/* 256QAM level of one dimension, unit average power */
static double qam_level(void)
{
    return (2.0 * (rng() % 16) - 15.0) / sqrt(170.0);
}

/* distance beyond the rounding of the exact value: |x - e| - |round(e) - e|, in LSB */
static double beyond_rounding(int32_t x, double exact)
{
    return fabs(x - exact) - fabs(floor(exact + 0.5) - exact);
}

typedef struct {
    double worst_quotient, worst_point, worst_sinr, worst_margin, worst_excess, worst_low_snr;
    long layers, void_layers;
} solver_stats_t;

/*
 * one RE through the gram normalization and the solver, against the double reference
 * on the same integer channel and samples; singular values of heff from sv, amplitude
 * scale, noise word nm * 2^ne with ne >= 0, so that the gram sums stay integers
 */
static int solver_trial(int receivers, int layers, const double *sv, double scale, int nm, int ne,
                        solver_stats_t *stats)
{
    double u_re[16], u_im[16], v_re[16], v_im[16], h_re[16], h_im[16], w_re[16], w_im[16];
    double y_re[4], y_im[4], sent_re[4], sent_im[4], ref_re[4], ref_im[4], ref_sinr[4];
    int64_t hi[4][4], hq[4][4], yi[4], yq[4], g_diag[4], g_off_re[6], g_off_im[6], z_re[4], z_im[4];
    double sigma2 = ldexp(nm, ne), smallest = sv[0], largest = sv[0], kappa, bound;
    mqr_mmse_in_t in;
    int32_t x_re[4], x_im[4];
    uint32_t sinr[4];
    int r, i, j, k;

    for (k = 1; k < layers; k++) {
        smallest = fmin(smallest, sv[k]);
        largest = fmax(largest, sv[k]);
    }
    /* condition number of A, before the rounding of heff to integers */
    kappa = (largest * largest * scale * scale + sigma2) / (smallest * smallest * scale * scale + sigma2);
    bound = 0.504 + 0.0029 * kappa;
    random_unitary(receivers, u_re, u_im);
    random_unitary(layers, v_re, v_im);
    /* heff = u sv v^h on the first layers columns of u */
    for (r = 0; r < receivers; r++)
        for (j = 0; j < layers; j++) {
            double er = 0.0, ei = 0.0;

            for (k = 0; k < layers; k++) {
                er += sv[k] * (u_re[r * 4 + k] * v_re[j * 4 + k] + u_im[r * 4 + k] * v_im[j * 4 + k]);
                ei += sv[k] * (u_im[r * 4 + k] * v_re[j * 4 + k] - u_re[r * 4 + k] * v_im[j * 4 + k]);
            }
            hi[r][j] = llround(er * scale);
            hq[r][j] = llround(ei * scale);
        }
    for (j = 0; j < layers; j++) {
        sent_re[j] = qam_level();
        sent_im[j] = qam_level();
    }
    for (r = 0; r < receivers; r++) {
        double er = 0.0, ei = 0.0;

        for (j = 0; j < layers; j++) {
            er += hi[r][j] * sent_re[j] - hq[r][j] * sent_im[j];
            ei += hi[r][j] * sent_im[j] + hq[r][j] * sent_re[j];
        }
        yi[r] = llround(er);
        yq[r] = llround(ei);
    }

    for (i = 0; i < layers; i++) {
        z_re[i] = z_im[i] = 0;
        for (r = 0; r < receivers; r++) {
            z_re[i] += hi[r][i] * yi[r] + hq[r][i] * yq[r];
            z_im[i] += hi[r][i] * yq[r] - hq[r][i] * yi[r];
        }
        for (j = 0; j <= i; j++) {
            int64_t gr = 0, gq = 0;

            for (r = 0; r < receivers; r++) {
                gr += hi[r][i] * hi[r][j] + hq[r][i] * hq[r][j];
                gq += hi[r][i] * hq[r][j] - hq[r][i] * hi[r][j];
            }
            if (i == j)
                g_diag[i] = gr + ((int64_t)nm << ne);
            else {
                g_off_re[mqr_model_mmse_off_index(i, j)] = gr;
                g_off_im[mqr_model_mmse_off_index(i, j)] = gq;
            }
        }
    }
    mqr_model_mmse_normalize(layers, g_diag, g_off_re, g_off_im, 0, z_re, z_im, 0,
                             (uint32_t)(nm | (ne & 0x3f) << 10), &in);
    mqr_model_mmse_solve(&in, x_re, x_im, sinr);

    for (r = 0; r < 4; r++) {
        y_re[r] = r < receivers ? (double)yi[r] : 0.0;
        y_im[r] = r < receivers ? (double)yq[r] : 0.0;
        for (j = 0; j < 4; j++) {
            h_re[r * 4 + j] = r < receivers && j < layers ? (double)hi[r][j] : 0.0;
            h_im[r * 4 + j] = r < receivers && j < layers ? (double)hq[r][j] : 0.0;
            w_re[r * 4 + j] = r == j ? 1.0 : 0.0;
            w_im[r * 4 + j] = 0.0;
        }
    }
    if (mqr_model_mmse_ref(receivers, layers, layers, h_re, h_im, w_re, w_im, y_re, y_im, sigma2, ref_re,
                           ref_im, ref_sinr) != 0)
        return 1;
    for (j = 0; j < layers; j++) {
        double eq = fmax(fabs(x_re[j] - 512.0 * ref_re[j]), fabs(x_im[j] - 512.0 * ref_im[j]));
        double ep = fmax(fabs(x_re[j] - 512.0 * sent_re[j]), fabs(x_im[j] - 512.0 * sent_im[j]));

        stats->layers++;
        if (sinr[j] == 0 && x_re[j] == 0 && x_im[j] == 0) {
            stats->void_layers++;
            continue;
        }
        stats->worst_quotient = fmax(stats->worst_quotient, eq);
        /* the budget is stated for points of at most 590 LSB per component */
        if (fabs(512.0 * ref_re[j]) <= 590.0 && fabs(512.0 * ref_im[j]) <= 590.0) {
            double excess = fmax(beyond_rounding(x_re[j], 512.0 * ref_re[j]), beyond_rounding(x_im[j], 512.0 * ref_im[j]));

            /* noisy REs are judged over the signal-to-noise ratios of the solver's unit bench, 5 dB and up */
            if (nm == 0 || smallest * smallest * scale * scale >= sqrt(10.0) * sigma2)
                stats->worst_margin = fmax(stats->worst_margin, eq - bound);
            else
                stats->worst_low_snr = fmax(stats->worst_low_snr, eq - bound);
            /* the solver's rows of its error budget beyond the rounding into the word */
            stats->worst_excess = fmax(stats->worst_excess, excess - (bound - 0.5));
        }
        /* the rounding of y to integers alone is 0.013 LSB at a scale of 20000 */
        if (scale >= 20000.0)
            stats->worst_point = fmax(stats->worst_point, ep);
        /* beyond the half LSB of the word's own rounding, relative to the exact value */
        if (nm > 0 && ref_sinr[j] * 64.0 < 65000.0)
            stats->worst_sinr =
                fmax(stats->worst_sinr, (fabs(sinr[j] - 64.0 * ref_sinr[j]) - 0.5) / (64.0 * ref_sinr[j]));
    }
    for (j = layers; j < 4; j++)
        if (x_re[j] || x_im[j] || sinr[j])
            return 1;
    return 0;
}

/* rank-deficient inputs: equal columns of heff, and a zero channel */
static int check_mmse_singular(void)
{
    int failures = 0, trial, worst = 0, layers, receivers;

    for (trial = 0; trial < 4000; trial++) {
        int64_t hi[4][4], hq[4][4], g_diag[4], g_off_re[6], g_off_im[6], z_re[4], z_im[4];
        int64_t yi[4], yq[4];
        int ne = 14 + (int)(rng() % 8), nm = 512 + (int)(rng() % 512);
        int copy, r, i, j;
        mqr_mmse_in_t in;
        int32_t x_re[4], x_im[4];
        uint32_t sinr[4];

        receivers = trial % 2 ? 4 : 2;
        layers = 2 + (int)(rng() % (receivers - 1));
        copy = (int)(rng() % (layers - 1));
        for (r = 0; r < receivers; r++) {
            yi[r] = (int64_t)(gauss() * 30000.0);
            yq[r] = (int64_t)(gauss() * 30000.0);
            for (j = 0; j < layers; j++) {
                hi[r][j] = (int64_t)(gauss() * 20000.0);
                hq[r][j] = (int64_t)(gauss() * 20000.0);
            }
            /* the last layer repeats an earlier one */
            hi[r][layers - 1] = hi[r][copy];
            hq[r][layers - 1] = hq[r][copy];
        }
        for (i = 0; i < layers; i++) {
            z_re[i] = z_im[i] = 0;
            for (r = 0; r < receivers; r++) {
                z_re[i] += hi[r][i] * yi[r] + hq[r][i] * yq[r];
                z_im[i] += hi[r][i] * yq[r] - hq[r][i] * yi[r];
            }
            for (j = 0; j <= i; j++) {
                int64_t gr = 0, gq = 0;

                for (r = 0; r < receivers; r++) {
                    gr += hi[r][i] * hi[r][j] + hq[r][i] * hq[r][j];
                    gq += hi[r][i] * hq[r][j] - hq[r][i] * hi[r][j];
                }
                if (i == j)
                    g_diag[i] = gr + (trial % 4 < 2 ? (int64_t)nm << ne : 0);
                else {
                    g_off_re[mqr_model_mmse_off_index(i, j)] = gr;
                    g_off_im[mqr_model_mmse_off_index(i, j)] = gq;
                }
            }
        }
        if (trial % 4 < 2) {
            mqr_model_mmse_normalize(layers, g_diag, g_off_re, g_off_im, 0, z_re, z_im, 0,
                                     (uint32_t)(nm | ne << 10), &in);
            mqr_model_mmse_solve(&in, x_re, x_im, sinr);
            /* the two equal layers share the singular direction: q at least 1/2 */
            if ((int)sinr[copy] > worst)
                worst = (int)sinr[copy];
            if ((int)sinr[layers - 1] > worst)
                worst = (int)sinr[layers - 1];
        } else {
            /* noiseless: only a fixed latency and bounded words are required */
            mqr_model_mmse_normalize(layers, g_diag, g_off_re, g_off_im, 0, z_re, z_im, 0, 0, &in);
            mqr_model_mmse_solve(&in, x_re, x_im, sinr);
        }
    }
    printf("mmse: solver, equal columns with noise, largest sinr word of the shared layers %d\n", worst);
    /* the specification's own bench bound: at or below 2, 128 in the word */
    failures += worst > 128;

    /* zero channel with noise: every active layer void or at zero */
    for (layers = 1; layers <= 4; layers++) {
        int64_t zero[6] = {0, 0, 0, 0, 0, 0}, diag[4] = {4096, 4096, 4096, 4096};
        mqr_mmse_in_t in;
        int32_t x_re[4], x_im[4];
        uint32_t sinr[4];
        int l;

        mqr_model_mmse_normalize(layers, diag, zero, zero, 0, zero, zero, 0, 512 | 3 << 10, &in);
        mqr_model_mmse_solve(&in, x_re, x_im, sinr);
        for (l = 0; l < 4; l++)
            failures += x_re[l] != 0 || x_im[l] != 0 || sinr[l] != 0;
    }
    printf("mmse: solver, singular inputs, %d failures\n", failures);
    return failures;
}

/* bit-exact solver against the reference, within the error budget of its specification */
static int check_mmse_solver(void)
{
    static const double scales[] = {3.0, 40.0, 900.0, 20000.0, 300000.0};
    int failures = 0, trial, k;
    solver_stats_t noiseless = {0, 0, 0, -1.0, -1.0, -1.0, 0, 0}, noisy = {0, 0, 0, -1.0, -1.0, -1.0, 0, 0};

    /* condition number of A at most 3.5: singular values within sqrt(3.5) of each other */
    for (trial = 0; trial < 20000; trial++) {
        int receivers = trial % 3 == 0 ? 2 : 4;
        int layers = 1 + (int)(rng() % receivers);
        double sv[4], scale = scales[trial % 5];

        for (k = 0; k < 4; k++)
            sv[k] = 1.0 + (sqrt(3.5) - 1.0) * (rng() % 1000) / 999.0;
        failures += solver_trial(receivers, layers, sv, scale, 0, 0, &noiseless);
    }
    printf("mmse: solver noiseless, condition <= 3.5, %ld layers, %ld void, worst %.3f LSB from the "
           "exact quotient, %.4f LSB over 0.504 + 0.0029 kappa, %.4f LSB over 0.004 + 0.0029 kappa beyond the "
           "rounding, %.3f LSB from the sent point at the two largest scales\n",
           noiseless.layers, noiseless.void_layers, noiseless.worst_quotient, noiseless.worst_margin,
           noiseless.worst_excess, noiseless.worst_point);
    failures += noiseless.void_layers != 0 || noiseless.worst_margin > 0.0 || noiseless.worst_excess > 0.0 ||
                noiseless.worst_point > 1.0;

    /* noise from 40 dB below the channel power to 10 dB above it */
    for (trial = 0; trial < 20000; trial++) {
        int receivers = trial % 3 == 0 ? 2 : 4;
        int layers = 1 + (int)(rng() % receivers);
        double sv[4], scale = 1000.0;
        int ne = (int)(rng() % 24), nm;

        for (k = 0; k < 4; k++)
            sv[k] = 0.3 + 3.0 * (rng() % 1000) / 999.0;
        nm = 512 + (int)(rng() % 512);
        if (ldexp(nm, ne) > 10.0 * scale * scale || ldexp(nm, ne) < 1e-4 * scale * scale)
            continue;
        failures += solver_trial(receivers, layers, sv, scale, nm, ne, &noisy);
    }
    printf("mmse: solver with noise, %ld layers, %ld void, worst %.3f LSB from the exact quotient, "
           "%.4f LSB over 0.504 + 0.0029 kappa (points within 590 LSB) at 5 dB and up, %.4f below 5 dB (not "
           "judged), sinr worst relative error %.4f\n",
           noisy.layers, noisy.void_layers, noisy.worst_quotient, noisy.worst_margin, noisy.worst_low_snr,
           noisy.worst_sinr);
    failures += noisy.worst_margin > 0.0;
    /* the specification states no sinr tolerance; 1 % is this test's own bound */
    failures += noisy.void_layers != 0 || noisy.worst_sinr > 0.01;
    failures += check_mmse_singular();
    printf("mmse: solver, %d failures\n", failures);
    return failures;
}

/* legal layer counts and codebook indices of the interface specification */
static void legal_spatial(int receivers, int *scheme, int *ports, int *layers, int *pmi)
{
    *ports = rng() % 2 ? 4 : 2;
    *scheme = rng() % 2 ? MQR_SCHEME_OLSM : MQR_SCHEME_CLSM;
    if (*scheme == MQR_SCHEME_OLSM)
        *layers = 2 + (int)(rng() % (*ports == 4 ? 3 : 1));
    else
        *layers = 1 + (int)(rng() % *ports);
    if (*layers > receivers)
        *layers = receivers;
    if (*scheme == MQR_SCHEME_OLSM && *layers < 2)
        *layers = 2;
    *pmi = *scheme == MQR_SCHEME_OLSM ? 0 : *ports == 4 ? (int)(rng() % 16) : *layers == 1 ? (int)(rng() % 4) : (int)(rng() % 2);
}

/* trials whose received words would not fit in 18 bits */
static long chain_skipped;

/*
 * whole spatial path of one beat against the reference: the channel is scale times
 * the first ports columns of a unitary matrix, so heff is well conditioned when
 * receivers >= ports; returns the worst errors through the pointers
 */
static int chain_trial(int receivers, int noisy, int any_ports, double *worst_quotient, double *worst_point,
                       double *worst_sinr)
{
    double u_re[16], u_im[16], h_re[16], h_im[16], w_re[16], w_im[16], y_re[4], y_im[4];
    double sent_re[4], sent_im[4], ref_re[4], ref_im[4], ref_sinr[4], sigma2 = 0.0;
    int scheme, ports, layers, pmi, index = (int)(rng() % 2400), a, p, l;
    int eh = -15 - (int)(rng() % 3), ey = eh + 1;
    double scale = 40000.0 + 20000.0 * (rng() % 1000) / 999.0;
    mqr_eq_beat_t beat;
    int32_t x_re[4], x_im[4];
    uint32_t sinr[4];

    legal_spatial(receivers, &scheme, &ports, &layers, &pmi);
    if (!any_ports && ports > receivers)
        ports = 2;
    if (layers > ports)
        layers = ports;
    random_unitary(receivers > ports ? receivers : ports, u_re, u_im);
    for (a = 0; a < 4; a++) {
        beat.h_exp[a] = eh;
        beat.y_exp[a] = ey;
        for (p = 0; p < 4; p++) {
            int use = a < receivers && p < ports;

            beat.h_re[a][p] = use ? (int32_t)lround(scale * u_re[a * 4 + p]) : 0;
            beat.h_im[a][p] = use ? (int32_t)lround(scale * u_im[a * 4 + p]) : 0;
            h_re[a * 4 + p] = ldexp(beat.h_re[a][p], eh);
            h_im[a * 4 + p] = ldexp(beat.h_im[a][p], eh);
        }
    }
    mqr_model_mmse_ref_precoder(scheme, ports, layers, mqr_model_mmse_codebook_index(scheme, ports, layers, pmi),
                                index, w_re, w_im);
    /* each port sends its data at the power of its CRS */
    for (p = 0; p < 16; p++) {
        w_re[p] *= sqrt((double)ports);
        w_im[p] *= sqrt((double)ports);
    }
    for (l = 0; l < layers; l++) {
        sent_re[l] = qam_level();
        sent_im[l] = qam_level();
    }
    beat.noise = 0;
    if (noisy) {
        int nm = 512 + (int)(rng() % 512), ne = -30 + (int)(rng() % 24);

        beat.noise = (uint32_t)(nm | (ne & 0x3f) << 10);
        sigma2 = ldexp(nm, ne);
    }
    for (a = 0; a < 4; a++) {
        double er = 0.0, ei = 0.0;

        for (p = 0; p < ports; p++)
            for (l = 0; l < layers; l++) {
                double cr = w_re[p * 4 + l] * sent_re[l] - w_im[p * 4 + l] * sent_im[l];
                double ci = w_re[p * 4 + l] * sent_im[l] + w_im[p * 4 + l] * sent_re[l];

                er += h_re[a * 4 + p] * cr - h_im[a * 4 + p] * ci;
                ei += h_re[a * 4 + p] * ci + h_im[a * 4 + p] * cr;
            }
        beat.y_re[a] = a < receivers ? (int32_t)lround(ldexp(er, -ey)) : 0;
        beat.y_im[a] = a < receivers ? (int32_t)lround(ldexp(ei, -ey)) : 0;
        y_re[a] = ldexp(beat.y_re[a], ey);
        y_im[a] = ldexp(beat.y_im[a], ey);
        if (beat.y_re[a] > 131071 || beat.y_re[a] < -131072 || beat.y_im[a] > 131071 || beat.y_im[a] < -131072) {
            chain_skipped++;
            return 0;
        }
    }

    mqr_model_eq_spatial(&beat, receivers, scheme, ports == 4 ? 2 : 1, layers - 1, pmi, index, x_re, x_im, sinr);
    if (mqr_model_mmse_ref(receivers, ports, layers, h_re, h_im, w_re, w_im, y_re, y_im, sigma2, ref_re, ref_im,
                           ref_sinr) != 0)
        return noisy ? 0 : 1;
    for (l = 0; l < 4; l++) {
        if (l >= layers) {
            if (x_re[l] || x_im[l] || sinr[l])
                return 1;
            continue;
        }
        *worst_quotient = fmax(*worst_quotient, fmax(fabs(x_re[l] - 512.0 * ref_re[l]), fabs(x_im[l] - 512.0 * ref_im[l])));
        *worst_point = fmax(*worst_point, fmax(fabs(x_re[l] - 512.0 * sent_re[l]), fabs(x_im[l] - 512.0 * sent_im[l])));
        if (noisy && ref_sinr[l] * 64.0 < 65000.0)
            *worst_sinr = fmax(*worst_sinr, (fabs(sinr[l] - 64.0 * ref_sinr[l]) - 0.5) / (64.0 * ref_sinr[l]));
        if (!noisy && sinr[l] != 65535)
            return 1;
    }
    return 0;
}

/*
 * void layers: a zero beat leaves every layer at zero with and without noise, and a channel
 * that is the same on every port cancels one layer of [1 1; 1 -1] and of W_0 columns 1 and 4,
 * which leaves void while the other layer keeps its point
 */
static int check_mmse_void(void)
{
    static const int cases[][4] = {{MQR_SCHEME_CLSM, 2, 1, 0}, {MQR_SCHEME_CLSM, 2, 2, 1}, {MQR_SCHEME_OLSM, 2, 2, 0},
                                   {MQR_SCHEME_CLSM, 4, 1, 3}, {MQR_SCHEME_CLSM, 4, 4, 0}, {MQR_SCHEME_OLSM, 4, 4, 0}};
    int failures = 0, kept = 0;
    unsigned c;
    int a, p, l, noisy, index;

    for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++)
        for (noisy = 0; noisy < 2; noisy++) {
            mqr_eq_beat_t beat;
            int32_t x_re[4], x_im[4];
            uint32_t sinr[4];

            memset(&beat, 0, sizeof(beat));
            for (a = 0; a < 4; a++) {
                beat.h_exp[a] = -16;
                beat.y_exp[a] = -14;
            }
            beat.noise = noisy ? (uint32_t)(700 | (-20 & 0x3f) << 10) : 0;
            mqr_model_eq_spatial(&beat, 4, cases[c][0], cases[c][1] == 4 ? 2 : 1, cases[c][2] - 1, cases[c][3], 5,
                                 x_re, x_im, sinr);
            for (l = 0; l < 4; l++)
                failures += x_re[l] != 0 || x_im[l] != 0 || sinr[l] != 0;
        }

    /* pmi 0 of two layers on two ports and on four, and large-delay cdd on two ports at an even and an odd
       index: layer 1 cancels, except on the odd index, where layer 0 does */
    for (c = 0; c < 4; c++)
        for (noisy = 0; noisy < 2; noisy++) {
            int ports = c == 1 ? 4 : 2, scheme = c >= 2 ? MQR_SCHEME_OLSM : MQR_SCHEME_CLSM;
            int gone = c == 3 ? 0 : 1;
            mqr_eq_beat_t beat;
            int32_t x_re[4], x_im[4];
            uint32_t sinr[4];
            double sent_re = 11.0 / sqrt(170.0), sent_im = -5.0 / sqrt(170.0);
            double gain = ports == 4 ? 2.0 * sqrt(2.0) : sqrt(2.0);

            index = c == 3 ? 7 : 6;
            memset(&beat, 0, sizeof(beat));
            beat.noise = noisy ? (uint32_t)(700 | (-20 & 0x3f) << 10) : 0;
            for (a = 0; a < 2; a++) {
                int32_t hr = a ? -30000 : 41000, hi = a ? 25000 : 7000;
                double yr, yi;

                beat.h_exp[a] = -16;
                beat.y_exp[a] = -15;
                for (p = 0; p < ports; p++) {
                    beat.h_re[a][p] = hr;
                    beat.h_im[a][p] = hi;
                }
                /* the kept column of P adds up to sqrt(2) on two ports and 2 sqrt(2) on four */
                yr = gain * (hr * sent_re - hi * sent_im) / 2.0;
                yi = gain * (hr * sent_im + hi * sent_re) / 2.0;
                beat.y_re[a] = (int32_t)lround(yr);
                beat.y_im[a] = (int32_t)lround(yi);
            }
            mqr_model_eq_spatial(&beat, 2, scheme, ports == 4 ? 2 : 1, 1, 0, index, x_re, x_im, sinr);
            failures += x_re[gone] != 0 || x_im[gone] != 0 || sinr[gone] != 0;
            failures += sinr[1 - gone] == 0 || (!noisy && sinr[1 - gone] != 65535);
            if (!noisy) {
                kept++;
                failures += fabs(x_re[1 - gone] - 512.0 * sent_re) > 1.0 || fabs(x_im[1 - gone] - 512.0 * sent_im) > 1.0;
            }
        }
    printf("mmse: void layers, %d kept layers checked against the sent point, %d failures\n", kept, failures);
    return failures;
}

/* precoding, gram and solver of a beat, noiseless within one lsb of the sent points */
static int check_mmse_chain(void)
{
    double quotient = 0.0, point = 0.0, sinr = 0.0, noisy_quotient = 0.0, noisy_point = 0.0;
    double wide_quotient = 0.0, wide_point = 0.0, wide_sinr = 0.0;
    int failures = 0, trial;

    for (trial = 0; trial < 20000; trial++)
        failures += chain_trial(trial % 2 ? 4 : 2, 0, 0, &quotient, &point, &sinr);
    printf("mmse: beat chain noiseless, receivers >= ports, worst %.3f LSB from the exact quotient, %.3f LSB "
           "from the sent point\n",
           quotient, point);
    failures += point > 1.0;
    for (trial = 0; trial < 20000; trial++)
        failures += chain_trial(trial % 2 ? 4 : 2, 1, 0, &noisy_quotient, &noisy_point, &sinr);
    printf("mmse: beat chain with noise, receivers >= ports, worst %.3f LSB from the exact quotient, sinr "
           "worst relative error %.4f\n",
           noisy_quotient, sinr);
    /* the specification states no sinr tolerance; 1 % is this test's own bound */
    failures += sinr > 0.01;

    /* four ports on two receivers: heff may be ill conditioned, figures only */
    for (trial = 0; trial < 20000; trial++)
        failures += chain_trial(2, 1, 1, &wide_quotient, &wide_point, &wide_sinr);
    printf("mmse: beat chain with noise, any ports on two receivers (not judged), worst %.3f LSB from the "
           "exact quotient, sinr worst relative error %.4f\n",
           wide_quotient, wide_sinr);
    printf("mmse: beat chain, %ld of 60000 trials left out with a received word over 18 bits\n", chain_skipped);
    failures += chain_skipped > 6000;
    failures += check_mmse_void();
    printf("mmse: beat chain, %d failures\n", failures);
    return failures;
}

/* time taps of every data symbol against the tabulated weights, and one two-tap value worked out by hand */
static int check_interp_taps(void)
{
    /* tau of the later tap per symbol over a denominator per table, 0 where the symbol has one tap */
    static const int normal0[14] = {0, 3, 6, 9, 0, 4, 8, 0, 3, 6, 9, 0, 15, 18};
    static const int normal1[14] = {0, 0, 1, 2, 3, 4, 5, 6, 0, 8, 9, 10, 11, 12};
    static const int extended0[12] = {0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 4, 5};
    static const int extended1[12] = {0, 0, 1, 2, 3, 4, 5, 0, 7, 8, 9, 10};
    static const int denominator[2][2] = {{12, 7}, {3, 6}};
    const int *tables[2][2] = {{normal0, normal1}, {extended0, extended1}};
    mqr_interp_taps_t taps;
    int failures = 0, cpext, group, sym, ctx;

    for (cpext = 0; cpext < 2; cpext++)
        for (group = 0; group < 2; group++)
            for (ctx = 0; ctx < 4; ctx++)
                for (sym = 1; sym < (cpext ? 12 : 14); sym++) {
                    int tau = tables[cpext][group][sym], den = denominator[cpext][group];
                    int want = (int)floor(16777216.0 * tau / den + 0.5);
                    int count = mqr_model_interp_taps(group, cpext, cpext ? 12 : 14, ctx, sym, MQR_INTERP_EXTRAPOLATE,
                                                      &taps);
                    int base = group ? 2 * (ctx % 2) : 0;
                    int bad = count != (tau ? 2 : 1);

                    if (tau) {
                        /* the taps bracket the symbol, or are the last two crs symbols */
                        bad |= taps.b[1] != want || taps.b[0] != MQR_INTERP_ONE - want || taps.sym[0] >= taps.sym[1] ||
                               taps.slot[0] != base + taps.ordinal[0] || taps.slot[1] != base + taps.ordinal[1] ||
                               taps.ordinal[1] != taps.ordinal[0] + 1;
                        bad |= tau < den ? !(taps.sym[0] < sym && sym < taps.sym[1]) : sym <= taps.sym[1];
                    } else {
                        int is_crs = group ? (sym == 1 || sym == (cpext ? 7 : 8)) : sym % (cpext ? 6 : 7) == 0 ||
                                     sym % (cpext ? 6 : 7) == (cpext ? 3 : 4);
                        bad |= taps.b[0] != MQR_INTERP_ONE || taps.b[1] != 0 ||
                               (is_crs ? taps.sym[0] != sym : taps.sym[0] != 1);
                        bad |= taps.slot[0] != base + taps.ordinal[0];
                    }
                    if (bad) {
                        printf("interp taps: cpext %d group %d ctx %d sym %d: %d taps, sym %d %d, b %d %d, slot %d %d\n",
                               cpext, group, ctx, sym, count, taps.sym[0], taps.sym[1], taps.b[0], taps.b[1],
                               taps.slot[0], taps.slot[1]);
                        failures++;
                    }
                }

    /* a shorter downlink part: group 0 has 0, 4 and 7, and symbol 8 extrapolates from 4 and 7 */
    mqr_model_interp_taps(0, 0, 9, 1, 8, MQR_INTERP_EXTRAPOLATE, &taps);
    if (taps.count != 2 || taps.sym[0] != 4 || taps.sym[1] != 7 || taps.b[1] != 22369621 || taps.slot[1] != 2) {
        printf("interp taps: nsym 9, sym 8: %d taps, sym %d %d, b1 %d\n", taps.count, taps.sym[0], taps.sym[1],
               taps.b[1]);
        failures++;
    }
    /* eleven symbols leave 0, 4 and 7 to group 0, so symbol 10 extrapolates to twice the span */
    mqr_model_interp_taps(0, 0, 11, 0, 10, MQR_INTERP_EXTRAPOLATE, &taps);
    if (taps.count != 2 || taps.sym[0] != 4 || taps.sym[1] != 7 || taps.b[1] != 33554432 ||
        taps.b[0] != -16777216) {
        printf("interp taps: nsym 11, sym 10: %d taps, sym %d %d, b %d %d\n", taps.count, taps.sym[0], taps.sym[1],
               taps.b[0], taps.b[1]);
        failures++;
    }
    /* the hold rule keeps the last crs symbol alone */
    mqr_model_interp_taps(1, 0, 14, 3, 12, MQR_INTERP_HOLD, &taps);
    if (taps.count != 1 || taps.sym[0] != 8 || taps.b[0] != MQR_INTERP_ONE || taps.b[1] != 0 || taps.slot[0] != 3) {
        printf("interp taps: hold, group 1 sym 12: %d taps, sym %d, slot %d\n", taps.count, taps.sym[0],
               taps.slot[0]);
        failures++;
    }

    printf("interp taps: %d failures\n", failures);
    return failures;
}

/*
 * cell 77, normal CP, subframe 3, symbol 4, 1.4 MHz: the 3GPP TS 36.211 sequence gives (a, b) of
 * (-1, -1), (1, 1), (1, -1) and (1, 1) for m = 0 to 3. The words below then reach 2^24 and
 * 2^24 - 2, lie beyond 20 bits, and saturate in Q alone.
 *
 * the symbol of two antennas at the word exponents -13 and -15 (tag exponents -11 and -13), one
 * port: antenna 0 holds (400000 (-1)^m, -300001), antenna 1 (1001 m^2, 3m). D = 2.56e13 and
 * 40080040, which aligns to 2505002, so S = 25600002505002, L = 44, Ms = 47683, K = 120, q = 7,
 * Rm = 34952, Pr = 1666616216: mant 794, e 1, 1588 against 1589.457 exactly. R = 3000007200012
 * + floor(40053992528 / 16): L = 41, mant 11453668, e = -9, 22370.445 against 22370.447.
 * T = (-769993399989, -240000800000) and (31831571728, -1321320), aligned by 4 and scaled by
 * 2^21: (-366213, -114442).
 *
 * The same symbol with every estimate 16 times larger at word exponents 4 lower, as the four
 * more fraction bits of the 24-bit estimates give it, multiplies every exact sum by 256 and
 * lowers 2E by 8, so every floor and every word stays the same.
 */
static int check_crs(void)
{
    static const int32_t y[4][2] = {
        {-8388608, -8388608}, {8388607, 8388607}, {3200000, 1600000}, {-4800000, 4000016}};
    static const int32_t h[4][2] = {{8388607, 0}, {8388607, 0}, {1600000, 4800000}, {-799984, 8388607}};
    static mqr_crs_symbol_t symbol;
    uint32_t noise, rsrp, rssi;
    int32_t freq_re, freq_im, time_re, time_im;
    int failures = 0, m, scale;

    for (m = 0; m < 4; m++) {
        int32_t h_re, h_im;

        mqr_model_crs_ls(77, 0, 3, 4, 6, m, y[m][0], y[m][1], &h_re, &h_im);
        if (h_re != h[m][0] || h_im != h[m][1]) {
            printf("crs ls: m %d, (%d, %d) gives (%d, %d), expected (%d, %d)\n", m, y[m][0], y[m][1], h_re, h_im,
                   h[m][0], h[m][1]);
            failures++;
        }
    }

    for (scale = 1; scale <= 16; scale += 15) {
        int shift = scale == 1 ? 0 : 4;

        memset(&symbol, 0, sizeof symbol);
        symbol.nrb = 6;
        symbol.ports_code = 0;
        symbol.group = 0;
        symbol.exp[0] = -13 - shift;
        symbol.exp[1] = -15 - shift;
        for (m = 0; m < 12; m++) {
            symbol.h_re[0][0][m] = scale * (m % 2 ? -400000 : 400000);
            symbol.h_im[0][0][m] = scale * -300001;
            symbol.h_re[1][0][m] = scale * 1001 * m * m;
            symbol.h_im[1][0][m] = scale * 3 * m;
        }
        noise = mqr_model_crs_noise_word(&symbol, 2);
        mqr_model_crs_power(&symbol, 2, &rsrp, &rssi);
        mqr_model_crs_stats(&symbol, NULL, 2, &freq_re, &freq_im, &time_re, &time_im);
        if (noise != ((1u << 10) | 794u) || rsrp != 0xf7aec4e4u || rssi != rsrp || freq_re != 0 || freq_im != 0 ||
            time_re != -366213 || time_im != -114442) {
            printf("crs words at scale %d: noise %#x, rsrp %#x, rssi %#x, freq (%d, %d), time (%d, %d), expected "
                   "0x71a, 0xf7aec4e4 twice, (0, 0), (-366213, -114442)\n",
                   scale, noise, rsrp, rssi, freq_re, freq_im, time_re, time_im);
            failures++;
        }
    }
    printf("crs estimator: %d failures\n", failures);
    return failures;
}

/*
 * with adv 0 the products are 2^26 x and 2^26 y, so shift s rounds the bin by 2^s, half up, and
 * the first rows take each shift of 0 to 6 in turn, the last one saturated. adv 512 and 1024 at
 * k 1 and N 2048 leave r 0 and turn by one and two quadrants. The last rows rotate by P = 111,
 * 1808, 152, 848 and 1200 (quadrants 0, 3, 0, 1 and 2) against the exact rotations
 * (6692237.07, 275726.97), (-1996764.95, 3753227.83), (-3551743.34, 6781518.31),
 * (-6345057.11, -860400.03), (-3789099.84, 1759067.33) and (-89184.80, -6817.02), each more
 * than (|x| + |y|) 2^-27 from a rounding tie at the CRS step and at the data RE's shift.
 */
static int check_rb_ramp(void)
{
    static const struct {
        int nsize, adv, k, x, y;
        int crs_re, crs_im, shift, data_re, data_im;
    } cases[] = {
        {0, 0, 5, 131071, -131072, 131071, -131072, 0, 131071, -131072},
        {0, 0, 5, 131072, 0, 131072, 0, 1, 65536, 0},
        {0, 0, 5, -131073, 5, -131073, 5, 1, -65536, 3},
        {0, 0, 5, 262142, -262144, 262142, -262144, 1, 131071, -131072},
        /* 131071.5 rounds to 131072 at s = 1 */
        {0, 0, 5, 262143, 0, 262143, 0, 2, 65536, 0},
        {0, 0, 5, -262146, 0, -262146, 0, 2, -65536, 0},
        {0, 0, 5, 524287, -524288, 524287, -524288, 3, 65536, -65536},
        {0, 0, 5, 1048576, 7, 1048576, 7, 4, 65536, 0},
        /* -131071.5 rounds up and fits at s = 4, but 131072.4 does not */
        {0, 0, 5, -2097152, 2097151, -2097152, 2097151, 5, -65536, 65536},
        {0, 0, 5, 4194303, -4194304, 4194303, -4194304, 6, 65536, -65536},
        {0, 0, 5, 8388607, -8388608, 8388607, -8388608, 6, 131071, -131072},
        /* the turn makes -131072 into 131072, which takes s = 1 */
        {4, 512, 1, 5, -131072, 131072, 5, 1, 65536, 3},
        {4, 512, 1, -8388608, -8388608, 8388607, -8388608, 6, 131071, -131072},
        {4, 1024, 1, -8388608, -8388608, 8388607, 8388607, 6, 131071, 131071},
        {4, 37, 3, 6400016, -1975312, 6692237, 275727, 6, 104566, 4308},
        {2, -77, 300, -4000019, 1440013, -1996765, 3753228, 5, -62399, 117288},
        {3, 100, 11, -123456, 7654321, -3551743, 6781518, 6, -55496, 105961},
        {1, -3, 50, 5000003, 4000001, -6345057, -860400, 6, -99142, -13444},
        {4, 400, 3, 2345678, -3456789, -3789100, 1759067, 5, -118409, 54971},
        {4, 400, 3, 80001, -40003, -89185, -6817, 0, -89185, -6817},
    };
    int failures = 0;
    unsigned i;

    for (i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        int32_t crs_re = cases[i].x, crs_im = cases[i].y, data_re = cases[i].x, data_im = cases[i].y;
        int shift;

        mqr_model_rb_ramp_crs(cases[i].nsize, cases[i].adv, cases[i].k, &crs_re, &crs_im);
        shift = mqr_model_rb_ramp_data(cases[i].nsize, cases[i].adv, cases[i].k, &data_re, &data_im);
        if (crs_re != cases[i].crs_re || crs_im != cases[i].crs_im || shift != cases[i].shift ||
            data_re != cases[i].data_re || data_im != cases[i].data_im) {
            printf("ramp: bin (%d, %d) adv %d k %d: crs (%d, %d) data s %d (%d, %d), expected (%d, %d) s %d (%d, %d)\n",
                   cases[i].x, cases[i].y, cases[i].adv, cases[i].k, crs_re, crs_im, shift, data_re, data_im,
                   cases[i].crs_re, cases[i].crs_im, cases[i].shift, cases[i].data_re, cases[i].data_im);
            failures++;
        }
    }
    printf("ramp removal: %u bins, %d failures\n", i, failures);
    return failures;
}

static void interp_setup(mqr_interp_in_t *in, int sc, int sym, int bw, int ports_code, int scheme, int pa, int pb)
{
    int p;

    memset(in, 0, sizeof *in);
    in->sc = sc;
    in->sym = sym;
    in->bw = bw;
    in->ports_code = ports_code;
    in->scheme = scheme;
    in->pa = pa;
    in->pb = pb;
    for (p = 0; p < MQR_MODEL_PORTS; p++)
        mqr_model_interp_taps(p / 2, 0, 14, 0, sym, MQR_INTERP_EXTRAPOLATE, &in->taps[p]);
}

static void interp_estimates(mqr_interp_in_t *in, int a, int p, int t, int e, int h0_re, int h0_im, int h1_re,
                             int h1_im)
{
    in->exp[a][p][t] = e;
    in->h0_re[a][p][t] = h0_re;
    in->h0_im[a][p][t] = h0_im;
    in->h1_re[a][p][t] = h1_re;
    in->h1_im[a][p][t] = h1_im;
}

static int check_interp_wide(void)
{
    static const int flat_h[4][2] = {{1234567, -7654321}, {-3000000, 2500000}, {8000000, -8388608}, {5, -6}};
    static const int flat_want[4][2] = {{13624, -84469}, {-33106, 27589}, {11035, -11572}, {0, 0}};
    mqr_interp_in_t in;
    mqr_interp_out_t out;
    int failures = 0, p, t;

    /*
     * sym 12, one port, 1.4 MHz, cell 0, P_A 1 dB: gamma 13310823, taps 7 and 11 with tau 5/4,
     * b1 = 20971520, gamma_1 = round(16638528.75) = 16638529 and gamma_0 = -3327706. sc 2 lies
     * at t = 2 above CRS 0 of symbol 7 (k0 0, w1 5592405) and at t = -1 below CRS 0 of symbol
     * 11 (k0 3, w1 -2796203): a = (-2218471, -1109235) and (19411617, -2773088). At e = -3 and
     * -2 the taps give v_t = (-3549553000000, 6433565000000) and (50470204600000,
     * 7764646900000), so v = (48695428100000, 10981429400000) after the shift of the first by
     * one. lambda = 46, X = 44, c_0 = 3, s = v >>> 28 = (181404, 40909) carries nowhere, so
     * c = 3 and h = (90702, 20455), against 90702.300 and 20454.505 exactly.
     */
    interp_setup(&in, 2, 12, 0, 0, MQR_SCHEME_SINGLE, 5, 0);
    interp_estimates(&in, 0, 0, 0, -3, 1000000, -2000000, 1200000, -1800000);
    interp_estimates(&in, 0, 0, 1, -2, 3000000, 500000, 2800000, 700000);
    mqr_model_interp(&in, 1, &out);
    if (out.a0[0][0] != -2218471 || out.a1[0][0] != -1109235 || out.a0[0][1] != 19411617 ||
        out.a1[0][1] != -2773088 || out.m[0][0] != 0 || out.m[0][1] != 0 || out.v_re[0][0] != 48695428100000LL ||
        out.v_im[0][0] != 10981429400000LL || out.h_exp[0] != 3 || out.h_re[0][0] != 90702 ||
        out.h_im[0][0] != 20455) {
        printf("interp two taps: a (%d, %d) (%d, %d), exponent %d, h (%d, %d), expected (-2218471, -1109235) "
               "(19411617, -2773088), 3, (90702, 20455)\n",
               out.a0[0][0], out.a1[0][0], out.a0[0][1], out.a1[0][1], out.h_exp[0], out.h_re[0][0], out.h_im[0][0]);
        failures++;
    }

    /*
     * sym 0, one port, P_A 0 dB (gamma 11863283), sc 3 midway between CRS 0 and 1: w1 = 2^23,
     * a = (5931641, 5931642). Antenna 0 holds (5931620, 1000) in both estimates at e = 0, so
     * v = (70368486708460, 11863283000), lambda = 46 and c_0 = 5, where the top 18 bits of I
     * are all ones (s = 2^18 - 1): at c_0 I would round to 131072, so c = 6 and h = (65536, 11),
     * against 65535.96 and 11.05. Antenna 1 holds (0, -2965810): v_Q = -35184243354230,
     * lambda = 45, c_0 = 4, s = -2^18, so c = 5 and h = (0, -65536), against -65535.96.
     */
    interp_setup(&in, 3, 0, 0, 0, MQR_SCHEME_SINGLE, 4, 0);
    interp_estimates(&in, 0, 0, 0, 0, 5931620, 1000, 5931620, 1000);
    interp_estimates(&in, 1, 0, 0, 0, 0, -2965810, 0, -2965810);
    mqr_model_interp(&in, 2, &out);
    if (out.a0[0][0] != 5931641 || out.a1[0][0] != 5931642 || out.h_exp[0] != 6 || out.h_re[0][0] != 65536 ||
        out.h_im[0][0] != 11 || out.h_exp[1] != 5 || out.h_re[1][0] != 0 || out.h_im[1][0] != -65536) {
        printf("interp carry: a (%d, %d), antenna 0 exponent %d h (%d, %d), antenna 1 exponent %d h (%d, %d), "
               "expected 6 (65536, 11) and 5 (0, -65536)\n",
               out.a0[0][0], out.a1[0][0], out.h_exp[0], out.h_re[0][0], out.h_im[0][0], out.h_exp[1],
               out.h_re[1][0], out.h_im[1][0]);
        failures++;
    }

    /*
     * a flat channel, four-port transmit diversity at P_A +3 dB (gamma 23698447), sym 12 with
     * both groups extrapolating: each port's estimates are one H at one exponent (-4 for ports
     * 0 and 1, -7 for 2 and 3), so v = gamma H exactly. Port 2 sets X = 47 - 3 = 44, c = 3:
     * h = (13624, -84469), (-33106, 27589), (11035, -11572) and (0, 0), against (13624.002,
     * -84468.872), (-33106.348, 27588.623), (11035.449, -11571.507) and (0.007, -0.008).
     */
    interp_setup(&in, 40, 12, 0, 2, MQR_SCHEME_TXDIV, 7, 0);
    for (p = 0; p < 4; p++)
        for (t = 0; t < 2; t++)
            interp_estimates(&in, 0, p, t, p < 2 ? -4 : -7, flat_h[p][0], flat_h[p][1], flat_h[p][0], flat_h[p][1]);
    mqr_model_interp(&in, 1, &out);
    if (out.h_exp[0] != 3) {
        printf("interp flat four ports: exponent %d, expected 3\n", out.h_exp[0]);
        failures++;
    }
    for (p = 0; p < 4; p++)
        if (out.v_re[0][p] != 23698447LL * flat_h[p][0] || out.v_im[0][p] != 23698447LL * flat_h[p][1] ||
            out.h_re[0][p] != flat_want[p][0] || out.h_im[0][p] != flat_want[p][1]) {
            printf("interp flat four ports: port %d h (%d, %d), expected (%d, %d)\n", p, out.h_re[0][p],
                   out.h_im[0][p], flat_want[p][0], flat_want[p][1]);
            failures++;
        }

    /*
     * the floors of the exponent, sym 0, one port, P_A 0 dB, sc 3 (a = 5931641 and 5931642).
     * Zero estimates at e = 5 leave c at c_min = -18. Estimates (1001, -3) and (-1001, 3) at
     * e = 0 cancel to v = (-1001, 3), lambda = 10, c_0 = -31 below c_min = -23, so c = -23,
     * k = 1 and the ties -500.5 and 1.5 round up to (-500, 2). Estimates (1, -1) at e = -20
     * give v = (11863283, -11863283) and c_0 = -37, below the field's -32: k = 12 and
     * h = (2896, -2896), against 2896.31 and -2896.31.
     */
    interp_setup(&in, 3, 0, 0, 0, MQR_SCHEME_SINGLE, 4, 0);
    interp_estimates(&in, 0, 0, 0, 5, 0, 0, 0, 0);
    interp_estimates(&in, 1, 0, 0, 0, 1001, -3, -1001, 3);
    interp_estimates(&in, 2, 0, 0, -20, 1, -1, 1, -1);
    mqr_model_interp(&in, 3, &out);
    if (out.h_exp[0] != -18 || out.h_re[0][0] != 0 || out.h_im[0][0] != 0 || out.h_exp[1] != -23 ||
        out.h_re[1][0] != -500 || out.h_im[1][0] != 2 || out.h_exp[2] != -32 || out.h_re[2][0] != 2896 ||
        out.h_im[2][0] != -2896) {
        printf("interp exponent floors: %d (%d, %d), %d (%d, %d), %d (%d, %d), expected -18 (0, 0), "
               "-23 (-500, 2), -32 (2896, -2896)\n",
               out.h_exp[0], out.h_re[0][0], out.h_im[0][0], out.h_exp[1], out.h_re[1][0], out.h_im[1][0],
               out.h_exp[2], out.h_re[2][0], out.h_im[2][0]);
        failures++;
    }
    printf("interp 24-bit estimates, hand-worked values: %d failures\n", failures);
    return failures;
}

typedef struct {
    long trials, carries, floors, ties;
    double worst_weight;
} interp_stats_t;

static int bit_length(int64_t v)
{
    uint64_t m = (uint64_t)(v >= 0 ? v : -v - 1);
    int n = 0;

    while (m) {
        m >>= 1;
        n++;
    }
    return n;
}

/* (x + 2^(k-1)) >>> k on 128 bits, 0 for a shift beyond the value */
static int64_t round128(__int128 x, int k)
{
    if (k >= 120)
        return 0;
    return (int64_t)((x + ((__int128)1 << (k - 1))) >> k);
}

/*
 * one RE of the model against the rules worked out independently: the weights against the
 * exact amplitude, time and frequency weights, every h against the exact sum rounded once,
 * and the exponent against the three steps that the unit uses in place of a search
 */
static int interp_judge(const mqr_interp_in_t *in, int num_antennas, const mqr_interp_out_t *out,
                        interp_stats_t *stats)
{
    static const double pa_db[8] = {-6.0, -4.77, -3.0, -1.77, 0.0, 1.0, 2.0, 3.0};
    static const double ratio_one_port[4] = {1.0, 0.8, 0.6, 0.4};
    static const double ratio_more_ports[4] = {1.25, 1.0, 0.75, 0.5};
    int ports = mqr_model_ports(in->ports_code);
    int crs_symbol = mqr_model_interp_is_crs_symbol(in->ports_code, in->cpext, in->sym);
    double ratio = crs_symbol ? (ports == 1 ? ratio_one_port[in->pb & 3] : ratio_more_ports[in->pb & 3]) : 1.0;
    double g = ports == 4 && in->scheme == MQR_SCHEME_TXDIV ? 2.0 : 1.0;
    double big_gamma = 16777216.0 * sqrt(pow(10.0, pa_db[in->pa & 7] / 10.0) * g * ratio / 2.0);
    int gamma = mqr_model_interp_amplitude(in->pa, in->pb, in->ports_code, in->scheme, crs_symbol);
    int failures = 0, a, p, t;

    stats->trials++;
    for (p = 0; p < ports; p++) {
        const mqr_interp_taps_t *taps = &in->taps[p];
        int64_t sum = 0;

        for (t = 0; t < taps->count; t++) {
            int k0 = mqr_model_interp_k0(p, in->cell_id, in->cpext, taps->sym[t]);
            double tau = taps->count == 1 ? 1.0 : (double)(in->sym - taps->sym[0]) / (taps->sym[1] - taps->sym[0]);
            double time = t ? tau : taps->count == 1 ? 1.0 : 1.0 - tau;
            int m, tt, d;
            double e0, e1;

            mqr_model_interp_bracket(mqr_model_nrb(in->bw), k0, in->sc, &m, &tt, &d);
            e0 = fabs(out->a0[p][t] - big_gamma * time * (1.0 - (double)tt / d));
            e1 = fabs(out->a1[p][t] - big_gamma * time * (double)tt / d);
            if (e0 > stats->worst_weight)
                stats->worst_weight = e0;
            if (e1 > stats->worst_weight)
                stats->worst_weight = e1;
            sum += (int64_t)out->a0[p][t] + out->a1[p][t];
        }
        if (sum != gamma) {
            printf("interp judge: port %d weights sum to %lld, gamma %d\n", p, (long long)sum, gamma);
            failures++;
        }
    }

    for (a = 0; a < num_antennas; a++) {
        int64_t v[MQR_MODEL_PORTS][2];
        int e_port[MQR_MODEL_PORTS];
        int e_max = -1000, x = -1000, c_min, c, c0, carry = 0, largest = 0;
        int64_t h_short[MQR_MODEL_PORTS][2];

        for (p = 0; p < ports; p++) {
            const mqr_interp_taps_t *taps = &in->taps[p];
            int e_low = 1000, part;

            e_port[p] = -1000;
            for (t = 0; t < taps->count; t++) {
                if (in->exp[a][p][t] > e_port[p])
                    e_port[p] = in->exp[a][p][t];
                if (in->exp[a][p][t] < e_low)
                    e_low = in->exp[a][p][t];
            }
            if (e_port[p] > e_max)
                e_max = e_port[p];
            for (part = 0; part < 2; part++) {
                __int128 exact = 0;

                for (t = 0; t < taps->count; t++) {
                    int64_t h0 = part ? in->h0_im[a][p][t] : in->h0_re[a][p][t];
                    int64_t h1 = part ? in->h1_im[a][p][t] : in->h1_re[a][p][t];

                    exact += ((__int128)out->a0[p][t] * h0 + (__int128)out->a1[p][t] * h1)
                             << (in->exp[a][p][t] - e_low);
                }
                /* the exact sum rounded once, at the model's exponent */
                if (round128(exact, out->h_exp[a] + 24 - e_low) != (part ? out->h_im[a][p] : out->h_re[a][p])) {
                    printf("interp judge: antenna %d port %d part %d h %d, exact sum rounds to %lld\n", a, p,
                           part, part ? out->h_im[a][p] : out->h_re[a][p],
                           (long long)round128(exact, out->h_exp[a] + 24 - e_low));
                    failures++;
                }
                if (out->h_exp[a] + 24 - e_low >= 1 && out->h_exp[a] + 24 - e_low < 120) {
                    __int128 half = (__int128)1 << (out->h_exp[a] + 23 - e_low);
                    __int128 rest = (exact + half) % (2 * half);

                    if (rest == 0)
                        stats->ties++;
                }
                v[p][part] = (int64_t)(exact >> (e_port[p] - e_low));
                if (v[p][part] != (part ? out->v_im[a][p] : out->v_re[a][p])) {
                    printf("interp judge: antenna %d port %d part %d v %lld, expected %lld\n", a, p, part,
                           (long long)(part ? out->v_im[a][p] : out->v_re[a][p]), (long long)v[p][part]);
                    failures++;
                }
            }
            part = bit_length(v[p][0]) > bit_length(v[p][1]) ? bit_length(v[p][0]) : bit_length(v[p][1]);
            if (part > 0 && part + e_port[p] > x)
                x = part + e_port[p];
        }

        /* steps 1 to 3 of the unit */
        c_min = e_max - 23 < -32 ? -32 : e_max - 23;
        c0 = x - 41;
        if (x == -1000 || c0 < c_min) {
            c = c_min;
            for (p = 0; p < ports; p++) {
                h_short[p][0] = round128(v[p][0], c + 24 - e_port[p]);
                h_short[p][1] = round128(v[p][1], c + 24 - e_port[p]);
            }
        } else {
            for (p = 0; p < ports; p++) {
                int part;

                for (part = 0; part < 2; part++) {
                    int shift = c0 + 23 - e_port[p];
                    int64_t s = shift >= 63 ? (v[p][part] < 0 ? -1 : 0) : v[p][part] >> shift;

                    if (s < -262144 || s > 262143) {
                        printf("interp judge: antenna %d port %d shifted component %lld beyond 19 bits\n", a, p,
                               (long long)s);
                        failures++;
                    }
                    if (s == 262143 || s == -262144)
                        carry = 1;
                    h_short[p][part] = s;
                }
            }
            c = c0 + carry;
            for (p = 0; p < ports; p++) {
                int part;

                for (part = 0; part < 2; part++)
                    h_short[p][part] = carry ? ((h_short[p][part] >> 1) + 1) >> 1 : (h_short[p][part] + 1) >> 1;
            }
        }
        stats->carries += carry;
        stats->floors += c == c_min;
        if (c != out->h_exp[a] || c_min != out->c_min[a]) {
            printf("interp judge: antenna %d exponent %d (c_min %d), the unit's steps give %d (c_min %d)\n", a,
                   out->h_exp[a], out->c_min[a], c, c_min);
            failures++;
        }
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            int64_t hr = p < ports ? h_short[p][0] : 0, hi = p < ports ? h_short[p][1] : 0;

            if (hr != out->h_re[a][p] || hi != out->h_im[a][p]) {
                printf("interp judge: antenna %d port %d h (%d, %d), the unit's steps give (%lld, %lld)\n", a, p,
                       out->h_re[a][p], out->h_im[a][p], (long long)hr, (long long)hi);
                failures++;
            }
            if (llabs(hr) > largest)
                largest = (int)llabs(hr);
            if (llabs(hi) > largest)
                largest = (int)llabs(hi);
        }
        if (largest >= 131072 || (c != c_min && largest < 65536)) {
            printf("interp judge: antenna %d largest component %d at exponent %d (c_min %d)\n", a, largest, c,
                   c_min);
            failures++;
        }
    }
    return failures;
}

static int random_estimate(void)
{
    int bits = (int)(interp_rng() % 25);
    int value = bits ? (int)(interp_rng() % (1u << bits)) - (int)(1u << (bits - 1)) : 0;

    if (interp_rng() % 16 == 0)
        value = interp_rng() & 1 ? 8388607 : -8388608;
    return value;
}

static int check_interp_exponent(void)
{
    static const int schemes[4] = {MQR_SCHEME_SINGLE, MQR_SCHEME_TXDIV, MQR_SCHEME_CLSM, MQR_SCHEME_OLSM};
    interp_stats_t stats = {0, 0, 0, 0, 0.0};
    mqr_interp_in_t in;
    mqr_interp_out_t out;
    int failures = 0, trial, a, p, t;
    long planted = 0, planted_carries = 0;

    /* random REs: every port, tap and bandwidth, exponents -32 to 20, flat and arbitrary estimates */
    for (trial = 0; trial < 100000 && failures < 10; trial++) {
        int cpext = (int)(interp_rng() % 2), nsym = (cpext ? 12 : 14) - (int)(interp_rng() % 4);
        int flat = interp_rng() % 4 == 0, shared = interp_rng() % 2, ctx = (int)(interp_rng() % 4);

        memset(&in, 0, sizeof in);
        in.bw = (int)(interp_rng() % 6);
        in.cpext = cpext;
        in.sym = (int)(interp_rng() % (cpext ? 12 : 14));
        in.sc = (int)(interp_rng() % (12 * mqr_model_nrb(in.bw)));
        in.cell_id = (int)(interp_rng() % 504);
        in.ports_code = (int)(interp_rng() % 4);
        in.scheme = schemes[interp_rng() % 4];
        in.pa = (int)(interp_rng() % 8);
        in.pb = (int)(interp_rng() % 4);
        for (p = 0; p < MQR_MODEL_PORTS; p++)
            mqr_model_interp_taps(p / 2, cpext, nsym, ctx, in.sym, MQR_INTERP_EXTRAPOLATE, &in.taps[p]);
        for (a = 0; a < 4; a++)
            for (p = 0; p < MQR_MODEL_PORTS; p++) {
                int e = (int)(interp_rng() % 53) - 32, hr = random_estimate(), hi = random_estimate();

                for (t = 0; t < 2; t++) {
                    if (!shared)
                        e = (int)(interp_rng() % 53) - 32;
                    if (flat)
                        interp_estimates(&in, a, p, t, e, hr, hi, hr, hi);
                    else
                        interp_estimates(&in, a, p, t, e, random_estimate(), random_estimate(), random_estimate(),
                                         random_estimate());
                }
            }
        mqr_model_interp(&in, 4, &out);
        failures += interp_judge(&in, 4, &out, &stats);
    }

    /*
     * planted carries: one tap at a CRS of the port (w1 = 0, so v = gamma H), with H chosen so
     * that the top 18 bits of v are all ones, or v at the bottom of its bit length
     */
    for (trial = 0; trial < 4000 && failures < 10; trial++) {
        int gamma, lambda, negative = (int)(interp_rng() % 2), e = (int)(interp_rng() % 53) - 32;
        int64_t h;

        interp_setup(&in, 0, 0, (int)(interp_rng() % 6), 0, MQR_SCHEME_SINGLE, (int)(interp_rng() % 8), (int)(interp_rng() % 4));
        in.sc = 6 * (int)(interp_rng() % (2 * mqr_model_nrb(in.bw) - 1));
        gamma = mqr_model_interp_amplitude(in.pa, in.pb, 0, MQR_SCHEME_SINGLE, 1);
        lambda = bit_length(gamma) + 18 + (int)(interp_rng() % 5);
        if (negative)
            h = ((int64_t)1 << lambda) / gamma;
        else
            h = (((int64_t)1 << lambda) - ((int64_t)1 << (lambda - 18)) + gamma - 1) / gamma;
        if (h > 8388607)
            continue;
        if (negative)
            h = -h;
        if (interp_rng() % 2)
            interp_estimates(&in, 0, 0, 0, e, (int)h, random_estimate() >> 8, 0, 0);
        else
            interp_estimates(&in, 0, 0, 0, e, random_estimate() >> 8, (int)h, 0, 0);
        mqr_model_interp(&in, 1, &out);
        failures += interp_judge(&in, 1, &out, &stats);
        planted++;
        planted_carries += out.h_exp[0] == bit_length(negative ? -h * gamma : h * gamma) + e - 41 + 1;
    }
    printf("interp exponent: %ld REs, %ld carries (%ld of %ld planted), %ld held at c_min, %ld ties, weights "
           "within %.2f of exact in units of 2^-24\n",
           stats.trials, stats.carries, planted_carries, planted, stats.floors, stats.ties, stats.worst_weight);
    if (planted_carries != planted || planted < 1000 || stats.floors == 0) {
        printf("interp exponent: the planted carries or the c_min hold were not reached\n");
        failures++;
    }
    if (stats.worst_weight > 7.3) {
        printf("interp exponent: a weight %.2f from exact, beyond 7.3\n", stats.worst_weight);
        failures++;
    }
    printf("interp exponent: %d failures\n", failures);
    return failures;
}

/* a point component anywhere in -1.15 to 1.15, so that its exact value often lies near a half LSB */
static double point_level(void)
{
    return 1.15 * (2.0 * (rng() % 1048576) / 1048575.0 - 1.0);
}

/* a complex gaussian channel row, scaled into words whose largest component lies in [2^16, 2^17) */
static int channel_words(int count, const double *re, const double *im, int32_t *w_re, int32_t *w_im)
{
    double largest = 0.0;
    int k, e;

    for (k = 0; k < count; k++)
        largest = fmax(largest, fmax(fabs(re[k]), fabs(im[k])));
    e = (int)floor(log2(largest)) - 16;
    /* a largest component that rounds to 2^17 takes the next exponent */
    if (lround(ldexp(largest, -e)) >= 131072)
        e++;
    for (k = 0; k < count; k++) {
        w_re[k] = (int32_t)lround(ldexp(re[k], -e));
        w_im[k] = (int32_t)lround(ldexp(im[k], -e));
    }
    return e;
}

typedef struct {
    double worst_excess, worst_quotient, worst_sinr;
    long symbols, other_word;
} excess_stats_t;

static void excess_add(excess_stats_t *stats, int32_t x, double exact)
{
    double excess = beyond_rounding(x, exact);

    stats->symbols++;
    stats->other_word += x != (int32_t)floor(exact + 0.5);
    stats->worst_excess = fmax(stats->worst_excess, excess);
    stats->worst_quotient = fmax(stats->worst_quotient, fabs(x - exact));
}

/* reciprocals and the mrc and sfbc symbol scaling on numbers worked out by hand */
static int check_eq_hand(void)
{
    mqr_eq_beat_t beat;
    int32_t x[2];
    uint32_t sinr;
    int failures = 0;

    /*
     * recip20: 2^19 takes T2[0] = 261888, p = 137304735744, delta = 134217728 >>> 14 = 8192 and
     * R = 2095104 + floor(2146435072 / 2^20) = 2097150 = 2^21 - 2. 2^20 - 1 takes T2[511] =
     * 131136: p = 137506684864... gives R = 1048577, and 2^40 / (2^20 - 1) = 1048577.000001.
     */
    if (mqr_model_eq_recip20_table(0) != 261888 || mqr_model_eq_recip20_table(511) != 131136 ||
        mqr_model_eq_recip20(1 << 19) != 2097150 || mqr_model_eq_recip20((1 << 20) - 1) != 1048577) {
        printf("recip20: table ends %d %d, R(2^19) %lld, R(2^20 - 1) %lld, expected 261888 131136 2097150 "
               "1048577\n",
               mqr_model_eq_recip20_table(0), mqr_model_eq_recip20_table(511),
               (long long)mqr_model_eq_recip20(1 << 19), (long long)mqr_model_eq_recip20((1 << 20) - 1));
        failures++;
    }

    /*
     * mrc on two antennas, eh = -16 for both, ey = -15 and -14: h = (70000, -30000) and
     * (-50000, 60000), y = (100000, 20000) and (-40000, 90000). c1 = (6400000000, 4400000000)
     * and (7400000000, -2100000000), XE = -30, so antenna 0 is shifted by one: C1 =
     * (10600000000, 100000000). G = 11900000000 at GE = -32, kD = 33, Dn = 45395 (45394.8),
     * R = 94613 and S = 33 + 8 - 32 + 30 = 39. N2 = C1 >>> 11 = (5175781, 48828), N' =
     * (2587891, 24414) and x = (1824, 17), against 1824.269 and 17.210 exactly.
     */
    memset(&beat, 0, sizeof beat);
    beat.h_exp[0] = beat.h_exp[1] = -16;
    beat.y_exp[0] = -15;
    beat.y_exp[1] = -14;
    beat.h_re[0][0] = 70000;
    beat.h_im[0][0] = -30000;
    beat.h_re[1][0] = -50000;
    beat.h_im[1][0] = 60000;
    beat.y_re[0] = 100000;
    beat.y_im[0] = 20000;
    beat.y_re[1] = -40000;
    beat.y_im[1] = 90000;
    mqr_model_eq_mrc(&beat, 2, x, &sinr);
    if (x[0] != 1824 || x[1] != 17 || sinr != 65535) {
        printf("eq mrc: x (%d, %d), sinr %u, expected (1824, 17) and 65535\n", x[0], x[1], sinr);
        failures++;
    }
    printf("eq hand-worked values: %d failures\n", failures);
    return failures;
}

/*
 * the solver on the words of its unit bench's half-LSB case: a_00 = 2^22, a_11 = 5 2^19, z_0 = 0,
 * z_1 = (3001, -1201), EZ - EA = 15, no noise. R_0 = recip20(2^19) = 2^21 - 2, so a_10 = -2^21
 * gives L_10 = round(-2^19 + 1/2) = -524287, M_10 = 524287, and N_0 = round(524287 v_1 / 2^20)
 * misses the half: with v_1 = (32011, -12811) (u_1 = z_1, kd_1 = 20, R_1 = 1398099, h = 17),
 * N_0 = (16005.47, -6405.49) rounds to (16005, -6405). a_10 = -2^21 - 1 gives L_10 = -2^19
 * exactly, M_10 = 2^19 and N_0 = v_1 / 2 = (16005.5, -6405.5), which rounds up to (16006, -6405).
 * Layer 1 is v_1 in both, because beta = 1 and N'·(2^21 - 2) / 2^31 rounds back to N.
 */
static int check_mmse_hand(void)
{
    static const int a_10[2] = {-2097152, -2097153};
    static const int want_0[2][2] = {{16005, -6405}, {16006, -6405}};
    int failures = 0, c;

    for (c = 0; c < 2; c++) {
        mqr_mmse_in_t in;
        int32_t x_re[4], x_im[4];
        uint32_t sinr[4];

        memset(&in, 0, sizeof in);
        in.layers = 2;
        in.a_diag[0] = 1 << 22;
        in.a_diag[1] = 5 << 19;
        in.a_off_re[0] = a_10[c];
        in.z_re[1] = 3001;
        in.z_im[1] = -1201;
        in.a_exp = 0;
        in.z_exp = 15;
        mqr_model_mmse_solve(&in, x_re, x_im, sinr);
        if (x_re[0] != want_0[c][0] || x_im[0] != want_0[c][1] || x_re[1] != 32011 || x_im[1] != -12811 ||
            sinr[0] != 65535 || sinr[1] != 65535 || x_re[2] || x_im[3] || sinr[2]) {
            printf("mmse half-LSB case, a_10 = %d: x (%d, %d) (%d, %d), expected (%d, %d) (32011, -12811)\n",
                   a_10[c], x_re[0], x_im[0], x_re[1], x_im[1], want_0[c][0], want_0[c][1]);
            failures++;
        }
    }
    printf("mmse hand-worked values: %d failures\n", failures);
    return failures;
}

/* one mrc, sfbc or sfbc-fstd pair of beats on channel words as the interpolator leaves them */
static void sfbc_trial(int receivers, int mode, int pair, int noisy, excess_stats_t *stats)
{
    mqr_eq_beat_t beat[2];
    double sent_re[2], sent_im[2], level = 0.4 + 0.6 * (rng() % 1000) / 999.0;
    int port_a = mode == MQR_EQ_FSTD ? pair % 2 : 0, port_b = mode == MQR_EQ_FSTD ? 2 + pair % 2 : 1;
    int32_t x[2][2];
    uint32_t sinr[2];
    int b, a, p, k;

    memset(beat, 0, sizeof beat);
    for (k = 0; k < 2; k++) {
        sent_re[k] = point_level();
        sent_im[k] = point_level();
    }
    for (b = 0; b < 2; b++)
        for (a = 0; a < receivers; a++) {
            double h_re[4], h_im[4], yr, yi;
            int ey;

            for (p = 0; p < 4; p++) {
                h_re[p] = gauss() * level;
                h_im[p] = gauss() * level;
            }
            beat[b].h_exp[a] = channel_words(4, h_re, h_im, beat[b].h_re[a], beat[b].h_im[a]);
            /* r0 = hA x0 - hB conj(x1), r1 = hA' x1 + hB' conj(x0), from the words */
            {
                double ar = ldexp(beat[b].h_re[a][port_a], beat[b].h_exp[a]);
                double ai = ldexp(beat[b].h_im[a][port_a], beat[b].h_exp[a]);
                double br = mode == MQR_EQ_MRC ? 0.0 : ldexp(beat[b].h_re[a][port_b], beat[b].h_exp[a]);
                double bi = mode == MQR_EQ_MRC ? 0.0 : ldexp(beat[b].h_im[a][port_b], beat[b].h_exp[a]);
                double xr = sent_re[b], xi = sent_im[b], cr = sent_re[1 - b], ci = -sent_im[1 - b];
                double sign = b ? 1.0 : -1.0;

                yr = ar * xr - ai * xi + sign * (br * cr - bi * ci);
                yi = ar * xi + ai * xr + sign * (br * ci + bi * cr);
            }
            ey = (int)floor(log2(fmax(fabs(yr), fabs(yi)))) - 16;
            if (lround(ldexp(fmax(fabs(yr), fabs(yi)), -ey)) >= 131072)
                ey++;
            beat[b].y_exp[a] = ey;
            beat[b].y_re[a] = (int32_t)lround(ldexp(yr, -ey));
            beat[b].y_im[a] = (int32_t)lround(ldexp(yi, -ey));
        }
    if (noisy) {
        int nm = 512 + (int)(rng() % 512), ne = -22 + (int)(rng() % 20);

        beat[0].noise = beat[1].noise = (uint32_t)(nm | (ne & 0x3f) << 10);
    }

    /* exact quotient of the words */
    {
        double n_re[2] = {0.0, 0.0}, n_im[2] = {0.0, 0.0}, d = 0.0, g[2] = {0.0, 0.0};
        double c1[2][2] = {{0.0, 0.0}, {0.0, 0.0}}, c2[2][2] = {{0.0, 0.0}, {0.0, 0.0}};

        for (b = 0; b < 2; b++)
            for (a = 0; a < receivers; a++) {
                double s = ldexp(1.0, beat[b].h_exp[a] + beat[b].y_exp[a]), t = ldexp(1.0, 2 * beat[b].h_exp[a]);
                double ar = beat[b].h_re[a][port_a], ai = beat[b].h_im[a][port_a];
                double br = mode == MQR_EQ_MRC ? 0.0 : beat[b].h_re[a][port_b];
                double bi = mode == MQR_EQ_MRC ? 0.0 : beat[b].h_im[a][port_b];
                double yr = beat[b].y_re[a], yi = beat[b].y_im[a];

                c1[b][0] += (ar * yr + ai * yi) * s;
                c1[b][1] += (ar * yi - ai * yr) * s;
                c2[b][0] += (br * yr + bi * yi) * s;
                c2[b][1] += (bi * yr - br * yi) * s;
                g[b] += (ar * ar + ai * ai + br * br + bi * bi) * t;
            }
        if (mode == MQR_EQ_MRC) {
            mqr_model_eq_mrc(&beat[0], receivers, x[0], &sinr[0]);
            n_re[0] = c1[0][0];
            n_im[0] = c1[0][1];
            d = g[0];
        } else {
            mqr_model_eq_pair(&beat[0], &beat[1], receivers, port_a, port_b, x[0], x[1], &sinr[0]);
            n_re[0] = c1[0][0] + c2[1][0];
            n_im[0] = c1[0][1] + c2[1][1];
            n_re[1] = c1[1][0] - c2[0][0];
            n_im[1] = c1[1][1] - c2[0][1];
            d = (g[0] + g[1]) / 2.0;
        }
        for (k = 0; k < (mode == MQR_EQ_MRC ? 1 : 2); k++) {
            double er = 512.0 * n_re[k] / d, ei = 512.0 * n_im[k] / d;

            if (fabs(er) <= 590.0 && fabs(ei) <= 590.0) {
                excess_add(stats, x[k][0], er);
                excess_add(stats, x[k][1], ei);
            }
        }
        if (noisy) {
            int nm = (int)(beat[0].noise & 0x3ff), ne = (int)((beat[0].noise >> 10) & 0x3f);
            double exact;

            if (ne >= 32)
                ne -= 64;
            exact = 64.0 * d / ldexp(nm, ne);
            if (exact < 65000.0)
                stats->worst_sinr = fmax(stats->worst_sinr, (fabs(sinr[0] - exact) - 0.5) / exact);
        }
    }
}

/* mrc and sfbc within 0.02 LSB beyond the rounding of the exact quotient of their words */
static int check_eq_sfbc(void)
{
    excess_stats_t mrc = {0.0, 0.0, 0.0, 0, 0}, pairs = {0.0, 0.0, 0.0, 0, 0}, noisy = {0.0, 0.0, 0.0, 0, 0};
    int failures = 0, trial;

    for (trial = 0; trial < 60000; trial++) {
        int receivers = trial % 2 ? 4 : 2, mode = trial % 3 == 0 ? MQR_EQ_MRC : trial % 3 == 1 ? MQR_EQ_SFBC : MQR_EQ_FSTD;

        sfbc_trial(receivers, mode, trial / 3, 0, mode == MQR_EQ_MRC ? &mrc : &pairs);
        sfbc_trial(receivers, mode, trial / 3, 1, &noisy);
    }
    printf("eq mrc: %ld components, worst %.4f LSB beyond the rounding of the exact quotient, %ld on another "
           "word\n",
           mrc.symbols, mrc.worst_excess, mrc.other_word);
    printf("eq sfbc and sfbc-fstd: %ld components, worst %.4f LSB beyond the rounding, %ld on another word\n",
           pairs.symbols, pairs.worst_excess, pairs.other_word);
    printf("eq with noise: worst %.4f LSB beyond the rounding, sinr worst relative error %.6f beyond half an "
           "LSB\n",
           noisy.worst_excess, noisy.worst_sinr);
    failures += mrc.worst_excess > 0.02 || pairs.worst_excess > 0.02 || noisy.worst_excess > 0.02;
    /* the specification states no sinr tolerance; 2^-14 is this test's own bound */
    failures += noisy.worst_sinr > 1.0 / 16384.0 || mrc.symbols < 20000 || pairs.symbols < 60000;
    printf("eq mrc and sfbc: %d failures\n", failures);
    return failures;
}

/*
 * the whole spatial path on four receive antennas against the exact zero-forcing solution of
 * its words: channel words as the interpolator leaves them, each antenna's largest component
 * in [2^16, 2^17), received words with 17 or 18 significant bits, and a channel whose singular
 * values lie within a factor of 2, so that the condition number of A is at most 4
 */
static int check_mmse_budget(void)
{
    excess_stats_t stats = {0.0, 0.0, 0.0, 0, 0};
    double worst_formula = -1.0;
    int failures = 0, trial;

    for (trial = 0; trial < 100000; trial++) {
        double u_re[16], u_im[16], v_re[16], v_im[16], sv[4], h_re[16], h_im[16], w_re[16], w_im[16];
        double y_re[4], y_im[4], sent_re[4], sent_im[4], ref_re[4], ref_im[4], ref_sinr[4];
        double level = ldexp(1.0, -(int)(rng() % 12)), smallest = 4.0, largest = 0.0, kappa;
        int scheme, ports, layers, pmi, index = (int)(rng() % 2400), a, p, l, k;
        mqr_eq_beat_t beat;
        int32_t x_re[4], x_im[4];
        uint32_t sinr[4];

        legal_spatial(4, &scheme, &ports, &layers, &pmi);
        if (layers > ports)
            layers = ports;
        random_unitary(4, u_re, u_im);
        random_unitary(ports, v_re, v_im);
        for (k = 0; k < 4; k++) {
            sv[k] = 1.0 + (rng() % 1000) / 999.0;
            if (k < ports) {
                smallest = fmin(smallest, sv[k]);
                largest = fmax(largest, sv[k]);
            }
        }
        kappa = largest * largest / (smallest * smallest);
        memset(&beat, 0, sizeof beat);
        for (a = 0; a < 4; a++) {
            double row_re[4] = {0.0, 0.0, 0.0, 0.0}, row_im[4] = {0.0, 0.0, 0.0, 0.0};

            /* h = u sv v^h over the ports */
            for (p = 0; p < ports; p++)
                for (k = 0; k < ports; k++) {
                    row_re[p] += level * sv[k] * (u_re[a * 4 + k] * v_re[p * 4 + k] + u_im[a * 4 + k] * v_im[p * 4 + k]);
                    row_im[p] += level * sv[k] * (u_im[a * 4 + k] * v_re[p * 4 + k] - u_re[a * 4 + k] * v_im[p * 4 + k]);
                }
            beat.h_exp[a] = channel_words(ports, row_re, row_im, beat.h_re[a], beat.h_im[a]);
            for (p = 0; p < 4; p++) {
                h_re[a * 4 + p] = ldexp(beat.h_re[a][p], beat.h_exp[a]);
                h_im[a * 4 + p] = ldexp(beat.h_im[a][p], beat.h_exp[a]);
            }
        }
        mqr_model_mmse_ref_precoder(scheme, ports, layers, mqr_model_mmse_codebook_index(scheme, ports, layers, pmi),
                                    index, w_re, w_im);
        for (p = 0; p < 16; p++) {
            w_re[p] *= sqrt((double)ports);
            w_im[p] *= sqrt((double)ports);
        }
        for (l = 0; l < layers; l++) {
            sent_re[l] = point_level();
            sent_im[l] = point_level();
        }
        for (a = 0; a < 4; a++) {
            double er = 0.0, ei = 0.0;
            int ey;

            for (p = 0; p < ports; p++)
                for (l = 0; l < layers; l++) {
                    double cr = w_re[p * 4 + l] * sent_re[l] - w_im[p * 4 + l] * sent_im[l];
                    double ci = w_re[p * 4 + l] * sent_im[l] + w_im[p * 4 + l] * sent_re[l];

                    er += h_re[a * 4 + p] * cr - h_im[a * 4 + p] * ci;
                    ei += h_re[a * 4 + p] * ci + h_im[a * 4 + p] * cr;
                }
            ey = (int)floor(log2(fmax(fabs(er), fabs(ei)))) - 16;
            if (lround(ldexp(fmax(fabs(er), fabs(ei)), -ey)) >= 131072)
                ey++;
            beat.y_exp[a] = ey;
            beat.y_re[a] = (int32_t)lround(ldexp(er, -ey));
            beat.y_im[a] = (int32_t)lround(ldexp(ei, -ey));
            y_re[a] = ldexp(beat.y_re[a], ey);
            y_im[a] = ldexp(beat.y_im[a], ey);
        }
        mqr_model_eq_spatial(&beat, 4, scheme, ports == 4 ? 2 : 1, layers - 1, pmi, index, x_re, x_im, sinr);
        if (mqr_model_mmse_ref(4, ports, layers, h_re, h_im, w_re, w_im, y_re, y_im, 0.0, ref_re, ref_im, ref_sinr) !=
            0) {
            failures++;
            continue;
        }
        for (l = 0; l < layers; l++) {
            double er = 512.0 * ref_re[l], ei = 512.0 * ref_im[l];
            double limit = 0.004 + 0.0062 * sqrt(kappa) + 0.0029 * kappa;

            if (fabs(er) > 590.0 || fabs(ei) > 590.0)
                continue;
            excess_add(&stats, x_re[l], er);
            excess_add(&stats, x_im[l], ei);
            worst_formula = fmax(worst_formula, fmax(beyond_rounding(x_re[l], er), beyond_rounding(x_im[l], ei)) - limit);
        }
    }
    printf("mmse: four receivers, condition <= 4, noiseless: %ld components, worst %.4f LSB beyond the rounding "
           "of the exact zero-forcing solution (%.4f beyond the derived bound), %ld on another word\n",
           stats.symbols, stats.worst_excess, worst_formula, stats.other_word);
    failures += stats.worst_excess > 0.03 || worst_formula > 0.0 || stats.symbols < 300000;
    printf("mmse: precision, %d failures\n", failures);
    return failures;
}

int main(void)
{
    int failures = check_fft() + check_fft_ofdm() + check_fft_rounding() + check_fft_sparse() + check_levels() + check_demap() + check_pss() + check_tables() + check_interp_taps() + check_interp_wide() + check_rb_ramp() + check_crs() + check_cordic() + check_frontend() + check_oscillator() +
                   check_sss_freq_est() + check_sss(0.0, 1) + check_sss(3300.0, 1) + check_sss(-5200.0, 1) +
                   check_sss(11500.0, 2) + check_sss(-6000.0, 0) + check_trk_loops() + check_mmse_precoders() +
                   check_mmse_ref() + check_mmse_solver() +
                   check_mmse_chain() + check_interp_exponent() + check_eq_hand() + check_mmse_hand() + check_eq_sfbc() + check_mmse_budget();

    printf("model self-test: %d failures\n", failures);
    return failures ? 1 : 0;
}
