#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_model.h"
#include "mqr_tx.h"

#define BW 5
#define NRB 100
#define NSC 1200
#define NFFT 2048
#define RX 2
#define SYMBOLS 14
#define SAMPLES 30720
#define SUBFRAMES 4
#define SEEDS 4
#define BACKOFF 16
#define CELL_ID 150
#define RULES 2

typedef struct {
    const char *name;
    int profile;
    double doppler_hz, drift_ppm;
    int ports;
} condition_t;

typedef struct {
    double error[RULES], power;
    long count;
} sum_t;

static double in_re[RX][(SUBFRAMES + 1) * SAMPLES], in_im[RX][(SUBFRAMES + 1) * SAMPLES];
static double y_re[SYMBOLS][RX][NSC], y_im[SYMBOLS][RX][NSC];
static double h_re[SYMBOLS][RX][MQR_MODEL_PORTS][2 * NRB], h_im[SYMBOLS][RX][MQR_MODEL_PORTS][2 * NRB];

static int symbol_start(int sym)
{
    int start = 0, i;

    for (i = 0; i < sym; i++)
        start += mqr_tx_cp_length(NFFT, 0, i % 7) + NFFT;
    return start + mqr_tx_cp_length(NFFT, 0, sym % 7);
}

/* window BACKOFF samples into the cp, unitary dft, ramp removal */
static void demodulate(int seq)
{
    static double re[NFFT], im[NFFT];
    int sym, rx, i, sc;

    for (sym = 0; sym < SYMBOLS; sym++)
        for (rx = 0; rx < RX; rx++) {
            long first = (long)seq * SAMPLES + symbol_start(sym) - BACKOFF;

            for (i = 0; i < NFFT; i++) {
                re[i] = in_re[rx][first + i];
                im[i] = in_im[rx][first + i];
            }
            mqr_tx_fft(re, im, NFFT, 0);
            for (sc = 0; sc < NSC; sc++) {
                int k = sc < NSC / 2 ? NFFT - NSC / 2 + sc : sc - NSC / 2 + 1;
                double angle = 2.0 * M_PI * (double)k * BACKOFF / NFFT;

                y_re[sym][rx][sc] = re[k] * cos(angle) - im[k] * sin(angle);
                y_im[sym][rx][sc] = re[k] * sin(angle) + im[k] * cos(angle);
            }
        }
}

/* least squares at every crs of the subframe, in units of the channel */
static void estimate(int sf, int ports, double scale)
{
    static uint8_t bits[4 * 110];
    int sym, rx, sc;

    for (sym = 0; sym < SYMBOLS; sym++) {
        int ns = 2 * sf + sym / 7;
        uint32_t c_init = (uint32_t)((1u << 10) * (7u * (ns + 1) + sym % 7 + 1) * (2u * CELL_ID + 1) + 2u * CELL_ID + 1u);

        mqr_tx_gold(c_init, 4 * 110, bits);
        for (sc = 0; sc < NSC; sc++) {
            int port = mqr_tx_crs_port(CELL_ID, ports, 0, sym, sc);
            int m = sc / 6;
            double c_re, c_im;

            if (port < 0)
                continue;
            c_re = (1 - 2 * bits[2 * (m + 110 - NRB)]) / sqrt(2.0);
            c_im = (1 - 2 * bits[2 * (m + 110 - NRB) + 1]) / sqrt(2.0);
            for (rx = 0; rx < RX; rx++) {
                /* y / c with |c| = 1 */
                h_re[sym][rx][port][m] = (y_re[sym][rx][sc] * c_re + y_im[sym][rx][sc] * c_im) / scale;
                h_im[sym][rx][port][m] = (y_im[sym][rx][sc] * c_re - y_re[sym][rx][sc] * c_im) / scale;
            }
        }
    }
}

/* the interpolated channel of a port at every subcarrier of a symbol by one time rule */
static void interpolate(int port, int sym, int rx, int rule, double *out_re, double *out_im)
{
    mqr_interp_taps_t taps;
    int sc, t;

    mqr_model_interp_taps(port / 2, 0, SYMBOLS, 0, sym, rule, &taps);
    for (sc = 0; sc < NSC; sc++) {
        out_re[sc] = 0.0;
        out_im[sc] = 0.0;
        for (t = 0; t < taps.count; t++) {
            int k0 = mqr_model_interp_k0(port, CELL_ID, 0, taps.sym[t]);
            int m, tt, d;
            double w, b = taps.b[t] / (double)MQR_INTERP_ONE;

            mqr_model_interp_bracket(NRB, k0, sc, &m, &tt, &d);
            w = (double)tt / d;
            out_re[sc] += b * ((1.0 - w) * h_re[taps.sym[t]][rx][port][m] + w * h_re[taps.sym[t]][rx][port][m + 1]);
            out_im[sc] += b * ((1.0 - w) * h_im[taps.sym[t]][rx][port][m] + w * h_im[taps.sym[t]][rx][port][m + 1]);
        }
    }
}

/* mean squared error of every symbol and port group over the seeds and subframes */
static void measure(const condition_t *cond, double snr_db, sum_t sums[2][SYMBOLS])
{
    static double est_re[NSC], est_im[NSC], true_re[NSC], true_im[NSC];
    int seed, seq, sym, rx, p, rule, sc;

    memset(sums, 0, 2 * SYMBOLS * sizeof(sum_t));
    for (seed = 0; seed < SEEDS; seed++) {
        mqr_tx_channel channel = {cond->doppler_hz, 0.0, cond->drift_ppm, snr_db, 12.0, cond->profile};
        mqr_tx *tx = mqr_tx_new(700 + seed, BW, 0, CELL_ID, RX, 1);
        mqr_tx_subframe sub;
        uint32_t samples[MQR_TX_MAX_RX];
        long n;

        mqr_tx_set_channel(tx, &channel);
        memset(&sub, 0, sizeof sub);
        sub.ports = cond->ports;
        sub.cfi = 2;
        sub.scheme = MQR_TX_SCHEME_TXDIV;
        sub.layers = 1;
        sub.mod[0] = 1;
        sub.pa = 4;
        sub.pb = 1;
        sub.rb[0] = sub.rb[1] = sub.rb[2] = 0xffffffffu;
        sub.rb[3] = 0xfu;
        for (seq = 0; seq <= SUBFRAMES; seq++)
            if (mqr_tx_push(tx, &sub) != seq) {
                fprintf(stderr, "transmitter refused a subframe: %s\n", mqr_tx_error(tx));
                exit(1);
            }
        for (n = 0; n < (SUBFRAMES + 1) * SAMPLES; n++) {
            mqr_tx_step(tx, samples);
            for (rx = 0; rx < RX; rx++)
                mqr_tx_exact(tx, rx, &in_re[rx][n], &in_im[rx][n]);
        }

        for (seq = 1; seq < SUBFRAMES; seq++) {
            demodulate(seq);
            estimate(mqr_tx_record_sf(tx, seq), cond->ports, mqr_tx_scale(tx));
            for (sym = 1; sym < SYMBOLS; sym++)
                for (rx = 0; rx < RX; rx++)
                    for (p = 0; p < cond->ports; p++) {
                        sum_t *s = &sums[p / 2][sym];

                        mqr_tx_true_channel(tx, seq, sym, rx, p, true_re, true_im);
                        for (rule = 0; rule < RULES; rule++) {
                            interpolate(p, sym, rx, rule, est_re, est_im);
                            for (sc = 0; sc < NSC; sc++) {
                                double er = est_re[sc] - true_re[sc], ei = est_im[sc] - true_im[sc];

                                s->error[rule] += er * er + ei * ei;
                            }
                        }
                        for (sc = 0; sc < NSC; sc++)
                            s->power += true_re[sc] * true_re[sc] + true_im[sc] * true_im[sc];
                        s->count += NSC;
                    }
        }
        mqr_tx_free(tx);
    }
}

static double db(double x)
{
    return 10.0 * log10(x);
}

int main(void)
{
    static const condition_t conditions[] = {
        {"flat, no drift", MQR_TX_CHANNEL_FLAT, 0.0, 0.0, 4},
        {"drift +20 ppm, flat", MQR_TX_CHANNEL_FLAT, 0.0, 20.0, 4},
        {"drift -20 ppm, flat", MQR_TX_CHANNEL_FLAT, 0.0, -20.0, 4},
        {"drift +20 ppm, multipath 5 Hz", MQR_TX_CHANNEL_MULTIPATH, 5.0, 20.0, 4},
        {"drift -20 ppm, multipath 5 Hz", MQR_TX_CHANNEL_MULTIPATH, 5.0, -20.0, 4},
        {"Doppler 300 Hz, flat fading", MQR_TX_CHANNEL_FLAT_FADING, 300.0, 0.0, 4},
        {"Doppler 300 Hz, multipath", MQR_TX_CHANNEL_MULTIPATH, 300.0, 0.0, 4},
    };
    static const double snrs[2] = {MQR_TX_NO_NOISE, 40.0};
    static sum_t sums[2][SYMBOLS];
    int c, v, g, sym, failures = 0;

    printf("channel estimate error after the last CRS symbol of each port group, hold against linear\n");
    printf("extrapolation, on the transmitter's true channel: 20 MHz, normal CP, 4 ports, %d receive\n", RX);
    printf("antennas, %d seeds of %d subframes, exact demodulation and LS, linear in frequency;\n", SEEDS,
           SUBFRAMES - 1);
    printf("mean squared error over every subcarrier relative to the mean channel power (dB),\n");
    printf("'crs' is the error in the CRS symbols of the group, where both rules take one tap\n\n");
    printf("%-32s %-6s %-5s %-12s %8s %8s %8s\n", "condition", "SNR", "group", "symbols", "crs", "hold",
           "extrap");
    for (c = 0; c < (int)(sizeof conditions / sizeof conditions[0]); c++)
        for (v = 0; v < 2; v++) {
            measure(&conditions[c], snrs[v], sums);
            for (g = 0; g < 2; g++) {
                double hold = 0.0, extrap = 0.0, power = 0.0, crs = 0.0, crs_power = 0.0;
                int first = g ? 9 : 12;

                for (sym = 1; sym < SYMBOLS; sym++) {
                    int is_crs = g ? (sym == 1 || sym == 8) : (sym % 7 == 0 || sym % 7 == 4);

                    if (is_crs) {
                        crs += sums[g][sym].error[MQR_INTERP_EXTRAPOLATE];
                        crs_power += sums[g][sym].power;
                        /* the two rules differ only after the last crs symbol */
                        if (sums[g][sym].error[0] != sums[g][sym].error[1])
                            failures++;
                    }
                    if (sym >= first) {
                        hold += sums[g][sym].error[MQR_INTERP_HOLD];
                        extrap += sums[g][sym].error[MQR_INTERP_EXTRAPOLATE];
                        power += sums[g][sym].power;
                    }
                }
                if (power <= 0.0 || crs_power <= 0.0) {
                    printf("%s: no channel power measured\n", conditions[c].name);
                    failures++;
                    continue;
                }
                /* a static channel is estimated exactly, or the driver or the true channel is wrong */
                if (c == 0 && v == 0 && (db(crs / crs_power) > -80.0 || db(extrap / power) > -80.0))
                    failures++;
                printf("%-32s %-6s %-5d %-12s %8.2f %8.2f %8.2f\n", conditions[c].name,
                       v ? "40 dB" : "none", g, g ? "9 to 13" : "12 and 13", db(crs / crs_power),
                       db(hold / power), db(extrap / power));
            }
            fflush(stdout);
        }
    if (failures)
        printf("%d inconsistent measurements\n", failures);
    return failures ? 1 : 0;
}
