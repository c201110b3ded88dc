#include <math.h>
#include <stdint.h>

#define FFT_REF_MAX 2048
#define FFT_REF_IQ_W 19
#define FFT_REF_FRAC 3
#define FFT_REF_BIN_FRAC 6
#define FFT_REF_BIN_W 24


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

/* one component of a packed sample, in units of the 16-bit input */
static double ref_component(uint64_t word, int index)
{
    int64_t field = (int64_t)(word >> (index * FFT_REF_IQ_W)) & ((1 << FFT_REF_IQ_W) - 1);

    if (field >= (1 << (FFT_REF_IQ_W - 1)))
        field -= 1 << FFT_REF_IQ_W;
    return ldexp((double)field, -FFT_REF_FRAC);
}

/* direct dft of the 19-bit samples in double precision */
static void ref_dft_bin(int n, const uint64_t *samples, int k, double *re, double *im)
{
    double sum_re = 0.0, sum_im = 0.0;
    int p;

    ref_table(n);
    for (p = 0; p < n; p++) {
        double x_re = ref_component(samples[p], 0);
        double x_im = ref_component(samples[p], 1);
        int a = (int)(((int64_t)p * k) % n);

        /* x * (cos - j sin) */
        sum_re += x_re * ref_cos[a] + x_im * ref_sin[a];
        sum_im += x_im * ref_cos[a] - x_re * ref_sin[a];
    }
    *re = sum_re;
    *im = sum_im;
}

/* one OFDM-like symbol: random QAM of the given order on the used subcarriers
   around an empty DC bin, empty guard bins, complex RMS level_db below 32767 */
static uint32_t ofdm_state;

static uint32_t ofdm_random(void)
{
    ofdm_state ^= ofdm_state << 13;
    ofdm_state ^= ofdm_state >> 17;
    ofdm_state ^= ofdm_state << 5;
    return ofdm_state;
}

/* a component rounded into the 19-bit word with its three fraction bits */
static uint64_t pack_component(double v)
{
    double top = ldexp(1.0, FFT_REF_IQ_W - 1);
    double r = floor(ldexp(v, FFT_REF_FRAC) + 0.5);

    if (r > top - 1.0)
        r = top - 1.0;
    if (r < -top)
        r = -top;
    return (uint64_t)(int64_t)r & ((1u << FFT_REF_IQ_W) - 1);
}

void fft_ref_ofdm(int n, int nused, int order, double level_db, int seed, uint64_t *samples)
{
    static double x_re[FFT_REF_MAX];
    static double x_im[FFT_REF_MAX];
    double norm = sqrt(2.0 * (order * order - 1) / 3.0);
    double scale = 32767.0 * pow(10.0, level_db / 20.0) / sqrt((double)nused);
    int j, k, p;

    ofdm_state = 0x9e3779b9u ^ (uint32_t)seed;
    ref_table(n);
    for (k = 0; k < n; k++) {
        x_re[k] = 0.0;
        x_im[k] = 0.0;
    }
    for (j = 0; j < nused; j++) {
        k = j < nused / 2 ? n - nused / 2 + j : j - nused / 2 + 1;
        x_re[k] = (2.0 * (ofdm_random() % order) - order + 1) / norm;
        x_im[k] = (2.0 * (ofdm_random() % order) - order + 1) / norm;
    }
    for (p = 0; p < n; p++) {
        double s_re = 0.0, s_im = 0.0;

        for (k = 0; k < n; k++) {
            int a = (int)(((int64_t)p * k) % n);

            if (x_re[k] == 0.0 && x_im[k] == 0.0)
                continue;
            s_re += x_re[k] * ref_cos[a] - x_im[k] * ref_sin[a];
            s_im += x_re[k] * ref_sin[a] + x_im[k] * ref_cos[a];
        }
        samples[p] = (pack_component(s_im * scale) << FFT_REF_IQ_W) | pack_component(s_re * scale);
    }
}

/* the dft of the symbol against the bins, whose lsb is 2^(exponent - 6): sqnr in dB, the largest
   and smallest component of the dft in bin lsb, the rms magnitude of the bins on the nused
   subcarriers in dB of 2^23, and the largest component error in bin lsb within dc_bins of dc and
   elsewhere */
void fft_ref_measure(int n, int nused, const uint64_t *samples, const int32_t *bins_re, const int32_t *bins_im,
                     int exponent, int dc_bins, double *sqnr_db, double *high, double *low, double *used_rms_db,
                     double *dc_error, double *other_error)
{
    double scale = ldexp(1.0, exponent - FFT_REF_BIN_FRAC);
    double signal = 0.0, noise = 0.0, used = 0.0;
    int count = 0;
    int k;

    if (nused == 0)
        nused = -n;
    *high = -1e300;
    *low = 1e300;
    *dc_error = 0.0;
    *other_error = 0.0;
    for (k = 0; k < n; k++) {
        double x_re, x_im, d_re, d_im;

        ref_dft_bin(n, samples, k, &x_re, &x_im);
        d_re = bins_re[k] * scale - x_re;
        d_im = bins_im[k] * scale - x_im;
        signal += x_re * x_re + x_im * x_im;
        noise += d_re * d_re + d_im * d_im;
        if (k <= dc_bins || k >= n - dc_bins)
            *dc_error = fmax(*dc_error, fmax(fabs(d_re), fabs(d_im)) / scale);
        else
            *other_error = fmax(*other_error, fmax(fabs(d_re), fabs(d_im)) / scale);
        x_re /= scale;
        x_im /= scale;
        *high = fmax(*high, fmax(x_re, x_im));
        *low = fmin(*low, fmin(x_re, x_im));
        if ((k >= 1 && k <= nused / 2) || (k >= n - nused / 2)) {
            used += (double)bins_re[k] * bins_re[k] + (double)bins_im[k] * bins_im[k];
            count++;
        }
    }
    *sqnr_db = noise == 0.0 ? 300.0 : signal == 0.0 ? -300.0 : 10.0 * log10(signal / noise);
    *used_rms_db = count == 0 ? -300.0 : 10.0 * log10(used / count / ldexp(1.0, 2 * (FFT_REF_BIN_W - 1)));
}
