#include <math.h>
#include <stdint.h>

#define FFT_REF_MAX 2048

static double ref_cos[FFT_REF_MAX];
static double ref_sin[FFT_REF_MAX];
static int ref_size;

static void ref_table(int n)
{
    int i;

    if (ref_size == n)
        return;
    for (i = 0; i < n; i++) {
        ref_cos[i] = cos(2.0 * M_PI * i / n);
        ref_sin[i] = sin(2.0 * M_PI * i / n);
    }
    ref_size = n;
}

/* direct dft of the int16 samples in double precision */
static void ref_dft_bin(int n, const uint32_t *samples, int k, double *re, double *im)
{
    double sum_re = 0.0, sum_im = 0.0;
    int p;

    ref_table(n);
    for (p = 0; p < n; p++) {
        double x_re = (int16_t)(samples[p] & 0xffff);
        double x_im = (int16_t)(samples[p] >> 16);
        int a = (int)(((int64_t)p * k) % n);

        /* x * (cos - j sin) */
        sum_re += x_re * ref_cos[a] + x_im * ref_sin[a];
        sum_im += x_im * ref_cos[a] - x_re * ref_sin[a];
    }
    *re = sum_re;
    *im = sum_im;
}

void fft_ref_bin(int n, const uint32_t *samples, int k, double *re, double *im)
{
    ref_dft_bin(n, samples, k, re, im);
}

/* sqnr in dB of b[k] * 2^e against the dft; 300 when the error is zero */
double fft_ref_sqnr_db(int n, const uint32_t *samples, const int32_t *bins_re, const int32_t *bins_im, int exponent)
{
    double scale = ldexp(1.0, exponent);
    double signal = 0.0, noise = 0.0;
    int k;

    for (k = 0; k < n; k++) {
        double x_re, x_im, d_re, d_im;

        ref_dft_bin(n, samples, k, &x_re, &x_im);
        d_re = bins_re[k] * scale - x_re;
        d_im = bins_im[k] * scale - x_im;
        signal += x_re * x_re + x_im * x_im;
        noise += d_re * d_re + d_im * d_im;
    }
    if (noise == 0.0)
        return 300.0;
    if (signal == 0.0)
        return -300.0;
    return 10.0 * log10(signal / noise);
}
