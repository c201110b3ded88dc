#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_tx.h"

/*
 * Demodulates the transmitter's own noiseless flat-channel output with an
 * independent float receiver and checks it against the records: every PDSCH
 * RE decodes to its recorded bits, the CRS and PSS sit where 3GPP TS 36.211
 * puts them, and the group counts add up.
 */

typedef struct {
    double re, im;
} cplx;

static cplx mul(cplx a, cplx b)
{
    cplx r = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
    return r;
}

static cplx conj_of(cplx a)
{
    cplx r = {a.re, -a.im};
    return r;
}

static cplx divide(cplx a, cplx b)
{
    double m = b.re * b.re + b.im * b.im;
    cplx r = {(a.re * b.re + a.im * b.im) / m, (a.im * b.re - a.re * b.im) / m};
    return r;
}

static unsigned slice(int mod, cplx x)
{
    unsigned best = 0;
    double best_distance = 1e30;
    unsigned bits;

    for (bits = 0; bits < (1u << mqr_tx_bits_per_symbol(mod)); bits++) {
        double re, im, d;
        mqr_tx_modulate(mod, bits, &re, &im);
        d = (re - x.re) * (re - x.re) + (im - x.im) * (im - x.im);
        if (d < best_distance) {
            best_distance = d;
            best = bits;
        }
    }
    return best;
}

static int failures;

static void expect(int condition, const char *what, int a, int b)
{
    if (!condition) {
        if (failures < 20)
            printf("FAIL %s (%d, %d)\n", what, a, b);
        failures++;
    }
}

/*
 * amplitude of the layers against the CRS with P_A 0 dB and P_B 1: each port sends its PDSCH at
 * its own CRS EPRE, twice that on the two ports of a four-port transmit-diversity RE, and a
 * precoder whose rows have power 1/ports is scaled up by sqrt(ports)
 */
static double pa_amplitude(int ports, int scheme, int sym_in_slot)
{
    (void)sym_in_slot;
    if (ports == 4 && scheme == MQR_TX_SCHEME_TXDIV)
        return sqrt(2.0);
    if (scheme == MQR_TX_SCHEME_CLSM || scheme == MQR_TX_SCHEME_OLSM)
        return sqrt((double)ports);
    return 1.0;
}

/* every RB of 20 MHz, one layer, P_A 0 dB and the usual P_B */
static void full_allocation(mqr_tx_subframe *config, int ports, int cfi, int scheme, int mod)
{
    memset(config, 0, sizeof(*config));
    config->ports = ports;
    config->cfi = cfi;
    config->scheme = scheme;
    config->layers = 1;
    config->mod[0] = mod;
    config->pa = 4;
    config->pb = ports == 1 ? 0 : 1;
    config->rb[0] = config->rb[1] = config->rb[2] = 0xFFFFFFFFu;
    config->rb[3] = 0xFu;
}

/* zero-forcing solve of y = H x for up to four layers, by elimination on the normal equations */
static void solve(int num_rx, int layers, cplx heff[4][4], const cplx *y, cplx *x)
{
    cplx a[4][5];
    int i, j, k, r;

    for (i = 0; i < layers; i++) {
        for (j = 0; j <= layers; j++) {
            a[i][j].re = a[i][j].im = 0.0;
            for (r = 0; r < num_rx; r++) {
                cplx t = mul(conj_of(heff[r][i]), j < layers ? heff[r][j] : y[r]);
                a[i][j].re += t.re;
                a[i][j].im += t.im;
            }
        }
    }
    for (k = 0; k < layers; k++)
        for (i = k + 1; i < layers; i++) {
            cplx f = divide(a[i][k], a[k][k]);
            for (j = k; j <= layers; j++) {
                cplx t = mul(f, a[k][j]);
                a[i][j].re -= t.re;
                a[i][j].im -= t.im;
            }
        }
    for (i = layers - 1; i >= 0; i--) {
        cplx v = a[i][layers];
        for (j = i + 1; j < layers; j++) {
            cplx t = mul(a[i][j], x[j]);
            v.re -= t.re;
            v.im -= t.im;
        }
        x[i] = divide(v, a[i][i]);
    }
}

static void run_case(int cell_id, int ports, int scheme, int layers, int pmi, int mod, int num_rx, int first_sf,
                     int num_sf)
{
    const int bw = 5;
    mqr_tx *tx = mqr_tx_new(7u + (unsigned)cell_id, bw, 0, cell_id, num_rx, first_sf);
    mqr_tx_channel channel = {0.0, 0.0, 0.0, MQR_TX_NO_NOISE, 12.0, MQR_TX_CHANNEL_UNITARY};
    mqr_tx_subframe config;
    int nrb = mqr_tx_nrb(bw), nsc = 12 * nrb, n_fft = mqr_tx_fft_size(bw);
    int spsf = mqr_tx_samples_per_subframe(tx);
    uint32_t *stream = malloc((size_t)spsf * num_rx * sizeof(uint32_t));
    double *re = malloc((size_t)n_fft * sizeof(double));
    double *im = malloc((size_t)n_fft * sizeof(double));
    cplx *bins = malloc((size_t)num_rx * 14 * nsc * sizeof(cplx));
    int seq;

    full_allocation(&config, ports, 2, scheme, mod);
    config.layers = layers;
    config.pmi = pmi;
    config.mod[1] = layers > 1 ? (mod + 1) & 3 : 0;

    if (scheme == MQR_TX_SCHEME_CLSM || scheme == MQR_TX_SCHEME_OLSM)
        mqr_tx_set_channel(tx, &channel);
    for (seq = 0; seq < num_sf; seq++) {
        int got = mqr_tx_push(tx, &config);
        expect(got == seq, mqr_tx_error(tx), got, seq);
    }

    for (seq = 0; seq < num_sf; seq++) {
        int sf = mqr_tx_record_sf(tx, seq);
        int i, r, sym, offset = 0, group_index = 0;
        cplx h[4][4];
        uint8_t gold[440];

        for (i = 0; i < spsf; i++) {
            uint32_t s[4];
            mqr_tx_step(tx, s);
            for (r = 0; r < num_rx; r++)
                stream[(size_t)i * num_rx + r] = s[r];
        }

        for (sym = 0; sym < 14; sym++) {
            int cp = mqr_tx_cp_length(n_fft, 0, sym % 7);
            for (r = 0; r < num_rx; r++) {
                int k;
                for (i = 0; i < n_fft; i++) {
                    uint32_t v = stream[(size_t)(offset + cp + i) * num_rx + r];
                    re[i] = (int16_t)(v & 0xFFFFu);
                    im[i] = (int16_t)(v >> 16);
                }
                mqr_tx_fft(re, im, n_fft, 0);
                for (k = 0; k < nsc; k++) {
                    int bin = k < 6 * nrb ? n_fft - 6 * nrb + k : k - 6 * nrb + 1;
                    bins[((size_t)r * 14 + sym) * nsc + k].re = re[bin];
                    bins[((size_t)r * 14 + sym) * nsc + k].im = im[bin];
                }
            }
            offset += cp + n_fft;
        }

        /* flat channel from the CRS of symbols 0 and 1 */
        memset(h, 0, sizeof(h));
        for (sym = 0; sym < 2; sym++) {
            uint32_t c_init = (uint32_t)((1u << 10) * (7u * (2 * sf + 1) + sym + 1) * (2u * cell_id + 1) +
                                         2u * cell_id + 1u);
            int k;
            mqr_tx_gold(c_init, 440, gold);
            for (k = 0; k < nsc; k++) {
                int port = mqr_tx_crs_port(cell_id, ports, 0, sym, k);
                int m = k / 6 + 110 - nrb;
                cplx ref = {(1 - 2 * gold[2 * m]) / sqrt(2.0), (1 - 2 * gold[2 * m + 1]) / sqrt(2.0)};
                if (port < 0)
                    continue;
                for (r = 0; r < num_rx; r++)
                    h[r][port] = divide(bins[((size_t)r * 14 + sym) * nsc + k], ref);
            }
        }

        /* CRS of every symbol agrees with the flat channel */
        for (sym = 0; sym < 14; sym++) {
            int ns = 2 * sf + sym / 7;
            uint32_t c_init = (uint32_t)((1u << 10) * (7u * (ns + 1) + sym % 7 + 1) * (2u * cell_id + 1) +
                                         2u * cell_id + 1u);
            int k;
            mqr_tx_gold(c_init, 440, gold);
            for (k = 0; k < nsc; k++) {
                int port = mqr_tx_crs_port(cell_id, ports, 0, sym, k);
                int m = k / 6 + 110 - nrb;
                cplx ref = {(1 - 2 * gold[2 * m]) / sqrt(2.0), (1 - 2 * gold[2 * m + 1]) / sqrt(2.0)};
                cplx e;
                if (port < 0)
                    continue;
                e = divide(bins[(size_t)sym * nsc + k], ref);
                expect(fabs(e.re - h[0][port].re) < 2.0 && fabs(e.im - h[0][port].im) < 2.0, "crs", sym, k);
            }
        }

        /* PSS correlation peak at its root */
        if (sf == 0 || sf == 5) {
            double pss_re[62], pss_im[62];
            int root, best = -1;
            double best_power = 0.0;
            for (root = 0; root < 3; root++) {
                cplx acc = {0.0, 0.0};
                int n;
                mqr_tx_pss(root, pss_re, pss_im);
                for (n = 0; n < 62; n++) {
                    cplx ref = {pss_re[n], -pss_im[n]};
                    acc.re += mul(bins[(size_t)6 * nsc + 6 * nrb - 31 + n], ref).re;
                    acc.im += mul(bins[(size_t)6 * nsc + 6 * nrb - 31 + n], ref).im;
                }
                if (acc.re * acc.re + acc.im * acc.im > best_power) {
                    best_power = acc.re * acc.re + acc.im * acc.im;
                    best = root;
                }
            }
            expect(best == cell_id % 3, "pss root", best, cell_id % 3);
        }

        /* PDSCH */
        {
            int groups = mqr_tx_record_groups(tx, seq);
            int counted = 0;
            for (sym = 0; sym < 14; sym++)
                counted += mqr_tx_record_symbol_groups(tx, seq, sym);
            expect(counted == groups, "symbol group sum", counted, groups);
            while (group_index < groups) {
                const mqr_tx_group *g = mqr_tx_record_group(tx, seq, group_index);
                int s = g->sym;
                double amplitude = pa_amplitude(ports, scheme, s % 7);
                if (scheme == MQR_TX_SCHEME_SINGLE) {
                    cplx y = bins[(size_t)s * nsc + g->sc];
                    cplx x = divide(y, h[0][0]);
                    x.re /= amplitude;
                    x.im /= amplitude;
                    expect(slice(mod, x) == g->bits[0], "single bits", s, g->sc);
                    expect(g->nbits[0] == mqr_tx_bits_per_symbol(mod), "nbits", g->nbits[0], mod);
                    group_index++;
                } else if (scheme == MQR_TX_SCHEME_TXDIV && ports == 2) {
                    const mqr_tx_group *g1 = mqr_tx_record_group(tx, seq, group_index + 1);
                    cplx a = {0, 0}, b = {0, 0};
                    double norm = 0.0;
                    for (r = 0; r < num_rx; r++) {
                        cplx y0 = bins[((size_t)r * 14 + s) * nsc + g->sc];
                        cplx y1 = bins[((size_t)r * 14 + s) * nsc + g1->sc];
                        cplx h0 = h[r][0], h1 = h[r][1];
                        cplx t0 = mul(conj_of(h0), y0), t1 = mul(h1, conj_of(y1));
                        cplx t2 = mul(conj_of(h0), y1), t3 = mul(h1, conj_of(y0));
                        a.re += t0.re + t1.re;
                        a.im += t0.im + t1.im;
                        b.re += t2.re - t3.re;
                        b.im += t2.im - t3.im;
                        norm += h0.re * h0.re + h0.im * h0.im + h1.re * h1.re + h1.im * h1.im;
                    }
                    a.re *= 1.0 / norm / amplitude;
                    a.im *= 1.0 / norm / amplitude;
                    b.re *= 1.0 / norm / amplitude;
                    b.im *= 1.0 / norm / amplitude;
                    expect(g1->sym == s, "pair symbol", g1->sym, s);
                    expect(slice(mod, a) == g->bits[0], "sfbc bits 0", s, g->sc);
                    expect(slice(mod, b) == g1->bits[0], "sfbc bits 1", s, g1->sc);
                    group_index += 2;
                } else if (scheme == MQR_TX_SCHEME_CLSM || scheme == MQR_TX_SCHEME_OLSM) {
                    double w_re[4][4], w_im[4][4];
                    cplx heff[4][4], y[4], x[4];
                    int layer, p, q, slot;
                    mqr_tx_precoder(ports, scheme, layers, pmi, group_index, w_re, w_im);
                    for (r = 0; r < num_rx; r++) {
                        y[r] = bins[((size_t)r * 14 + s) * nsc + g->sc];
                        for (layer = 0; layer < layers; layer++) {
                            heff[r][layer].re = heff[r][layer].im = 0.0;
                            for (p = 0; p < ports; p++) {
                                cplx w = {amplitude * w_re[p][layer], amplitude * w_im[p][layer]};
                                cplx t = mul(h[r][p], w);
                                heff[r][layer].re += t.re;
                                heff[r][layer].im += t.im;
                            }
                        }
                    }
                    solve(num_rx, layers, heff, y, x);
                    expect(g->layers == layers, "layers", g->layers, layers);
                    for (layer = 0; layer < layers; layer++) {
                        q = mqr_tx_layer_codeword(layers, layer, &slot);
                        expect(g->nbits[layer] == mqr_tx_bits_per_symbol(config.mod[q]), "layer bits", layer,
                               g->nbits[layer]);
                        expect(slice(config.mod[q], x[layer]) == g->bits[layer], "layer symbol", s, g->sc);
                    }
                    group_index++;
                } else {
                    /* other schemes: count only */
                    group_index++;
                }
            }
        }
        /* PDSCH EPRE of each port against its CRS EPRE, from the port signals over the square unitary
           channel of the spatial-multiplexing cases */
        if ((scheme == MQR_TX_SCHEME_CLSM || scheme == MQR_TX_SCHEME_OLSM) && num_rx == ports) {
            int groups = mqr_tx_record_groups(tx, seq), index, p;
            double port_power[4] = {0.0, 0.0, 0.0, 0.0};
            for (index = 0; index < groups; index++) {
                const mqr_tx_group *g = mqr_tx_record_group(tx, seq, index);
                cplx y[4], x[4];
                for (r = 0; r < num_rx; r++)
                    y[r] = bins[((size_t)r * 14 + g->sym) * nsc + g->sc];
                solve(num_rx, ports, h, y, x);
                for (p = 0; p < ports; p++)
                    port_power[p] += x[p].re * x[p].re + x[p].im * x[p].im;
            }
            for (p = 0; p < ports; p++)
                expect(groups > 0 && fabs(port_power[p] / groups - 1.0) < 0.03, "port PDSCH EPRE over CRS EPRE",
                       scheme * 10 + ports, (int)lround(1000.0 * port_power[p] / (groups > 0 ? groups : 1)));
        }
        mqr_tx_record_release(tx, seq);
    }
    free(stream);
    free(re);
    free(im);
    free(bins);
    mqr_tx_free(tx);
}

static int near(double a, double b)
{
    return fabs(a - b) < 1e-9;
}

/* one precoder entry against a hand-computed value */
static void expect_entry(int ports, int scheme, int layers, int pmi, int index, int port, int layer, double re,
                         double im)
{
    double w_re[4][4], w_im[4][4];
    int status = mqr_tx_precoder(ports, scheme, layers, pmi, index, w_re, w_im);

    expect(status == 0, "precoder refused", ports * 100 + layers * 10 + scheme, pmi);
    expect(near(w_re[port][layer], re) && near(w_im[port][layer], im), "precoder entry",
           ports * 1000 + pmi * 10 + layers, index * 100 + port * 10 + layer);
}

/* every legal precoder has orthogonal columns of power 1/layers, so one RE sends unit power */
static void check_precoder_power(int ports, int scheme, int layers, int pmi, int index)
{
    double w_re[4][4], w_im[4][4];
    int status = mqr_tx_precoder(ports, scheme, layers, pmi, index, w_re, w_im);
    double total = 0.0;
    int p, k, l;

    expect(status == 0, "legal precoder refused", ports * 100 + layers * 10 + scheme, pmi);
    for (k = 0; k < layers; k++)
        for (l = 0; l < layers; l++) {
            double re = 0.0, im = 0.0;
            for (p = 0; p < ports; p++) {
                re += w_re[p][k] * w_re[p][l] + w_im[p][k] * w_im[p][l];
                im += w_re[p][k] * w_im[p][l] - w_im[p][k] * w_re[p][l];
            }
            expect(near(re, k == l ? 1.0 / layers : 0.0) && near(im, 0.0), "precoder columns",
                   ports * 1000 + pmi * 10 + layers, index * 100 + k * 10 + l);
        }
    for (p = 0; p < 4; p++)
        for (l = 0; l < 4; l++) {
            total += w_re[p][l] * w_re[p][l] + w_im[p][l] * w_im[p][l];
            if (p >= ports || l >= layers)
                expect(w_re[p][l] == 0.0 && w_im[p][l] == 0.0, "precoder outside its size", p, l);
        }
    expect(near(total, 1.0), "precoder power", ports * 100 + layers, pmi);
}

/* 3GPP TS 36.211, tables 6.3.4.2.2-1, 6.3.4.2.3-1 and 6.3.4.2.3-2, checked by hand-computed entries */
static void check_precoders(void)
{
    const double h = sqrt(0.5);
    const double q = 0.5 * sqrt(0.5);
    double c_re[4][4], c_im[4][4];
    int layers, pmi, index, p;

    for (pmi = 0; pmi < 4; pmi++)
        check_precoder_power(2, MQR_TX_SCHEME_CLSM, 1, pmi, 0);
    for (pmi = 0; pmi < 2; pmi++)
        check_precoder_power(2, MQR_TX_SCHEME_CLSM, 2, pmi, 0);
    for (layers = 1; layers <= 4; layers++)
        for (pmi = 0; pmi < 16; pmi++)
            check_precoder_power(4, MQR_TX_SCHEME_CLSM, layers, pmi, 0);
    for (index = 0; index < 24; index++) {
        check_precoder_power(2, MQR_TX_SCHEME_OLSM, 2, 0, index);
        for (layers = 2; layers <= 4; layers++)
            check_precoder_power(4, MQR_TX_SCHEME_OLSM, layers, 0, index);
    }

    /* combinations outside the descriptor's table */
    {
        double w_re[4][4], w_im[4][4];
        expect(mqr_tx_precoder(2, MQR_TX_SCHEME_CLSM, 2, 2, 0, w_re, w_im) != 0, "2 ports, 2 layers, PMI 2", 0, 0);
        expect(mqr_tx_precoder(2, MQR_TX_SCHEME_CLSM, 3, 0, 0, w_re, w_im) != 0, "2 ports, 3 layers", 0, 0);
        expect(mqr_tx_precoder(2, MQR_TX_SCHEME_OLSM, 1, 0, 0, w_re, w_im) != 0, "open loop, 1 layer", 0, 0);
        expect(mqr_tx_precoder(4, MQR_TX_SCHEME_OLSM, 2, 3, 0, w_re, w_im) != 0, "open loop, PMI 3", 0, 0);
        expect(mqr_tx_precoder(1, MQR_TX_SCHEME_CLSM, 1, 0, 0, w_re, w_im) != 0, "closed loop, 1 port", 0, 0);
    }

    /* two ports: [1, j]/sqrt(2); two layers at PMI 0 and 1 are [1 1; 1 -1]/2 and [1 1; j -j]/2 */
    expect_entry(2, MQR_TX_SCHEME_CLSM, 1, 2, 0, 0, 0, h, 0.0);
    expect_entry(2, MQR_TX_SCHEME_CLSM, 1, 2, 0, 1, 0, 0.0, h);
    expect_entry(2, MQR_TX_SCHEME_CLSM, 1, 1, 0, 1, 0, -h, 0.0);
    expect_entry(2, MQR_TX_SCHEME_CLSM, 2, 0, 0, 0, 1, 0.5, 0.0);
    expect_entry(2, MQR_TX_SCHEME_CLSM, 2, 0, 0, 1, 1, -0.5, 0.0);
    expect_entry(2, MQR_TX_SCHEME_CLSM, 2, 1, 0, 1, 0, 0.0, 0.5);
    expect_entry(2, MQR_TX_SCHEME_CLSM, 2, 1, 0, 1, 1, 0.0, -0.5);

    /* W0{14}/sqrt(2), u0 = [1 -1 -1 -1] */
    expect_entry(4, MQR_TX_SCHEME_CLSM, 2, 0, 0, 0, 0, q, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 2, 0, 0, 1, 1, -q, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 2, 0, 0, 3, 1, q, 0.0);
    /* W1{1}, u1 = [1 -j 1 j] */
    expect_entry(4, MQR_TX_SCHEME_CLSM, 1, 1, 0, 0, 0, 0.5, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 1, 1, 0, 1, 0, 0.0, 0.5);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 1, 1, 0, 2, 0, -0.5, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 1, 1, 0, 3, 0, 0.0, -0.5);
    /* W2{3214}/2, u2 = [1 1 -1 1]: the first layer is column 3 */
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 2, 0, 0, 0, 0.25, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 2, 0, 3, 0, 0.25, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 2, 0, 0, 1, -0.25, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 2, 0, 1, 2, -0.25, 0.0);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 2, 0, 3, 3, 0.25, 0.0);
    /* W4{124}/sqrt(3), u4 = [1 (-1-j)/sqrt(2) -j (1-j)/sqrt(2)]: column 4 row 3 is -u4(3) conj(u4(4))/2 */
    expect_entry(4, MQR_TX_SCHEME_CLSM, 3, 4, 0, 2, 2, -0.25 * sqrt(2.0) / sqrt(3.0), 0.25 * sqrt(2.0) / sqrt(3.0));
    /* W6{1324}/2, u6 = [1 (1+j)/sqrt(2) -j (-1+j)/sqrt(2)]: layer 1 is column 3, row 1 is u0 conj(u2)/2 negated */
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 6, 0, 0, 1, 0.0, -0.25);
    expect_entry(4, MQR_TX_SCHEME_CLSM, 4, 6, 0, 2, 1, 0.25, 0.0);

    /* open loop on two ports: W D(i) U = [1 1; 1 -1]/2 for even i and [1 1; -1 1]/2 for odd i */
    for (index = 0; index < 4; index++) {
        expect_entry(2, MQR_TX_SCHEME_OLSM, 2, 0, index, 0, 0, 0.5, 0.0);
        expect_entry(2, MQR_TX_SCHEME_OLSM, 2, 0, index, 0, 1, 0.5, 0.0);
        expect_entry(2, MQR_TX_SCHEME_OLSM, 2, 0, index, 1, 0, index % 2 ? -0.5 : 0.5, 0.0);
        expect_entry(2, MQR_TX_SCHEME_OLSM, 2, 0, index, 1, 1, index % 2 ? 0.5 : -0.5, 0.0);
    }

    /*
     * open loop on four ports: C_k of codebook index 12 + (i / layers) mod 4,
     * then D(i) U. Two layers: the first column of D(i) U is [1, (-1)^i]/sqrt(2)
     * and the second [1, -(-1)^i]/sqrt(2).
     */
    for (index = 0; index < 20; index++) {
        double w_re[4][4], w_im[4][4];
        int n = 12 + (index / 2) % 4;
        double sign = index % 2 ? -1.0 : 1.0;
        mqr_tx_precoder(4, MQR_TX_SCHEME_CLSM, 2, n, 0, c_re, c_im);
        mqr_tx_precoder(4, MQR_TX_SCHEME_OLSM, 2, 0, index, w_re, w_im);
        for (p = 0; p < 4; p++) {
            double first = (c_re[p][0] + sign * c_re[p][1]) * h;
            double second = (c_re[p][0] - sign * c_re[p][1]) * h;
            expect(near(w_re[p][0], first) && near(w_re[p][1], second) && near(w_im[p][0], 0.0) &&
                       near(w_im[p][1], 0.0),
                   "open-loop cycling", index, p);
        }
    }
    /* three layers at i = 4: W13{123}/sqrt(3) D(4) U, and D(4) U column 0 is [1, e^(-j8pi/3), e^(-j16pi/3)]/sqrt(3) */
    {
        double w_re[4][4], w_im[4][4];
        double d_re[3] = {1.0, -0.5, -0.5};
        double d_im[3] = {0.0, -sqrt(3.0) / 2.0, sqrt(3.0) / 2.0};
        int k;
        mqr_tx_precoder(4, MQR_TX_SCHEME_CLSM, 3, 13, 0, c_re, c_im);
        mqr_tx_precoder(4, MQR_TX_SCHEME_OLSM, 3, 0, 4, w_re, w_im);
        for (p = 0; p < 4; p++) {
            double re = 0.0, im = 0.0;
            for (k = 0; k < 3; k++) {
                re += (c_re[p][k] * d_re[k] - c_im[p][k] * d_im[k]) / sqrt(3.0);
                im += (c_re[p][k] * d_im[k] + c_im[p][k] * d_re[k]) / sqrt(3.0);
            }
            expect(near(w_re[p][0], re) && near(w_im[p][0], im), "open loop, three layers", 4, p);
        }
    }
}

/* 3GPP TS 36.211, section 6.3.3.2: layer, codeword and symbol slot per layer count */
static void check_layer_mapping(void)
{
    static const int expected[4][4][2] = {
        {{0, 0}},
        {{0, 0}, {1, 0}},
        {{0, 0}, {1, 0}, {1, 1}},
        {{0, 0}, {0, 1}, {1, 0}, {1, 1}},
    };
    static const int counts[4][2] = {{1, 0}, {1, 1}, {1, 2}, {2, 2}};
    int layers, layer;

    for (layers = 1; layers <= 4; layers++) {
        expect(mqr_tx_codewords(layers) == (layers == 1 ? 1 : 2), "codewords", layers, mqr_tx_codewords(layers));
        expect(mqr_tx_codeword_layers(layers, 0) == counts[layers - 1][0], "codeword 0 layers", layers, 0);
        expect(mqr_tx_codeword_layers(layers, 1) == counts[layers - 1][1], "codeword 1 layers", layers, 1);
        for (layer = 0; layer < layers; layer++) {
            int slot = -1;
            int codeword = mqr_tx_layer_codeword(layers, layer, &slot);
            expect(codeword == expected[layers - 1][layer][0] && slot == expected[layers - 1][layer][1],
                   "layer mapping", layers, layer);
        }
    }
}

/* entries of 3GPP TS 36.211, tables 7.1.3-1, 7.1.4-1 and 7.1.5-1 */
static void check_mapping(void)
{
    static const struct {
        int mod;
        unsigned bits;
        int re, im;
        double norm;
    } points[] = {
        {1, 0x0, 1, 1, 10.0},   {1, 0x4, 3, 1, 10.0},   {1, 0xF, -3, -3, 10.0}, {1, 0x2, 1, -1, 10.0},
        {2, 0x00, 3, 3, 42.0},  {2, 0x30, 1, 1, 42.0},  {2, 0x28, 3, 7, 42.0},  {2, 0x3F, -7, -7, 42.0},
        {3, 0x00, 5, 5, 170.0}, {3, 0x03, -5, -5, 170.0},
    };
    size_t i;

    for (i = 0; i < sizeof(points) / sizeof(points[0]); i++) {
        /* table strings are b(0) first, stored here with b(0) in bit 0 */
        double re, im;
        mqr_tx_modulate(points[i].mod, points[i].bits, &re, &im);
        expect(fabs(re * sqrt(points[i].norm) - points[i].re) < 1e-9 &&
                   fabs(im * sqrt(points[i].norm) - points[i].im) < 1e-9,
               "mapping", points[i].mod, (int)points[i].bits);
    }
}

/* normalized correlation of 62 bins around DC with a sequence, 1 for a flat channel */
static double sync_match(const cplx *bins, int nrb, const double *seq_re, const double *seq_im)
{
    cplx acc = {0.0, 0.0};
    double power = 0.0, seq_power = 0.0;
    int n;

    for (n = 0; n < 62; n++) {
        cplx ref = {seq_re[n], seq_im ? -seq_im[n] : 0.0};
        cplx y = bins[6 * nrb - 31 + n];
        cplx t = mul(y, ref);
        acc.re += t.re;
        acc.im += t.im;
        power += y.re * y.re + y.im * y.im;
        seq_power += ref.re * ref.re + ref.im * ref.im;
    }
    return sqrt((acc.re * acc.re + acc.im * acc.im) / (power * seq_power));
}

/* TDD: SSS in the last symbol of subframes 0 and 5, PSS in the third symbol of subframes 1 and 6, and
   neither in the FDD places */
static void check_tdd_sync(int cp_ext)
{
    const int bw = 5, cell_id = 301;
    mqr_tx *tx = mqr_tx_new(99u, bw, cp_ext, cell_id, 1, 0);
    mqr_tx_subframe config;
    int nrb = mqr_tx_nrb(bw), nsc = 12 * nrb, n_fft = mqr_tx_fft_size(bw);
    int nslot = mqr_tx_symbols_per_slot(cp_ext);
    int spsf = mqr_tx_samples_per_subframe(tx);
    uint32_t *stream = malloc((size_t)spsf * sizeof(uint32_t));
    double *re = malloc((size_t)n_fft * sizeof(double));
    double *im = malloc((size_t)n_fft * sizeof(double));
    cplx *bins = malloc((size_t)2 * nslot * nsc * sizeof(cplx));
    double pss_re[62], pss_im[62], sss[62];
    int seq;

    mqr_tx_set_tdd(tx, 1);
    full_allocation(&config, 1, 2, MQR_TX_SCHEME_SINGLE, 0);
    for (seq = 0; seq < 7; seq++)
        expect(mqr_tx_push(tx, &config) == seq, mqr_tx_error(tx), seq, cp_ext);

    mqr_tx_pss(cell_id % 3, pss_re, pss_im);
    for (seq = 0; seq < 7; seq++) {
        int i, sym, offset = 0;
        for (i = 0; i < spsf; i++) {
            uint32_t sample[4];
            mqr_tx_step(tx, sample);
            stream[i] = sample[0];
        }
        for (sym = 0; sym < 2 * nslot; sym++) {
            int cp = mqr_tx_cp_length(n_fft, cp_ext, sym % nslot);
            int k;
            for (i = 0; i < n_fft; i++) {
                re[i] = (int16_t)(stream[offset + cp + i] & 0xFFFFu);
                im[i] = (int16_t)(stream[offset + cp + i] >> 16);
            }
            mqr_tx_fft(re, im, n_fft, 0);
            for (k = 0; k < nsc; k++) {
                int bin = k < 6 * nrb ? n_fft - 6 * nrb + k : k - 6 * nrb + 1;
                bins[(size_t)sym * nsc + k].re = re[bin];
                bins[(size_t)sym * nsc + k].im = im[bin];
            }
            offset += cp + n_fft;
        }
        if (seq == 0 || seq == 5) {
            mqr_tx_sss(cell_id / 3, cell_id % 3, seq == 5, sss);
            expect(sync_match(bins + (size_t)(2 * nslot - 1) * nsc, nrb, sss, NULL) > 0.99, "tdd sss", seq, cp_ext);
            expect(sync_match(bins + (size_t)(nslot - 2) * nsc, nrb, sss, NULL) < 0.5, "no fdd sss", seq, cp_ext);
            expect(sync_match(bins + (size_t)(nslot - 1) * nsc, nrb, pss_re, pss_im) < 0.5, "no fdd pss", seq,
                   cp_ext);
        }
        if (seq == 1 || seq == 6)
            expect(sync_match(bins + (size_t)2 * nsc, nrb, pss_re, pss_im) > 0.99, "tdd pss", seq, cp_ext);
        mqr_tx_record_release(tx, seq);
    }
    free(stream);
    free(re);
    free(im);
    free(bins);
    mqr_tx_free(tx);
}

/* the clipping count: none at the usual backoff, some with none */
static void check_clipping(void)
{
    int backoff;

    for (backoff = 0; backoff <= 12; backoff += 12) {
        mqr_tx *tx = mqr_tx_new(43u, 5, 0, 12, 2, 2);
        mqr_tx_channel channel = {0.0, 0.0, 0.0, MQR_TX_NO_NOISE, (double)backoff, MQR_TX_CHANNEL_FLAT};
        mqr_tx_subframe config;
        int i, spsf = mqr_tx_samples_per_subframe(tx);

        full_allocation(&config, 2, 2, MQR_TX_SCHEME_TXDIV, 1);
        mqr_tx_set_channel(tx, &channel);
        expect(mqr_tx_push(tx, &config) == 0, mqr_tx_error(tx), 0, 0);
        for (i = 0; i < spsf; i++) {
            uint32_t s[4];
            mqr_tx_step(tx, s);
        }
        expect(backoff ? mqr_tx_clipped(tx) == 0 : mqr_tx_clipped(tx) > 1000, "clipped sample parts", backoff,
               (int)mqr_tx_clipped(tx));
        mqr_tx_free(tx);
    }
}

/* a subframe of six downlink symbols keeps the PDSCH of symbols 1 to 5 of a full one and no more */
static void check_pdsch_symbols(void)
{
    mqr_tx *tx = mqr_tx_new(41u, 5, 0, 77, 2, 3);
    mqr_tx_subframe config;
    int sym;

    full_allocation(&config, 2, 1, MQR_TX_SCHEME_CLSM, 3);
    expect(mqr_tx_push(tx, &config) == 0, mqr_tx_error(tx), 0, 0);
    mqr_tx_set_pdsch_symbols(tx, 6);
    expect(mqr_tx_push(tx, &config) == 1, mqr_tx_error(tx), 1, 0);
    for (sym = 0; sym < 14; sym++) {
        int full = mqr_tx_record_symbol_groups(tx, 0, sym), part = mqr_tx_record_symbol_groups(tx, 1, sym);
        expect(part == (sym < 6 ? full : 0), "PDSCH of a six-symbol subframe", sym, part);
        expect(sym == 0 || full > 0, "PDSCH of a full subframe", sym, full);
    }
    mqr_tx_free(tx);
}

/* sparse control region: CRS and the 16 PCFICH REs in symbol 0, nothing else before the PDSCH, and the level
   of each subframe as set when it was pushed */
static void check_sparse_control(int cell_id, int ports)
{
    const int bw = 5, cfi = 3;
    const double levels[2] = {0.0, 3.0};
    mqr_tx *tx = mqr_tx_new(31u, bw, 0, cell_id, 1, 1);
    mqr_tx_subframe config;
    int nrb = mqr_tx_nrb(bw), nsc = 12 * nrb, n_fft = mqr_tx_fft_size(bw);
    int spsf = mqr_tx_samples_per_subframe(tx);
    uint32_t *stream = malloc((size_t)spsf * sizeof(uint32_t));
    double *re = malloc((size_t)n_fft * sizeof(double));
    double *im = malloc((size_t)n_fft * sizeof(double));
    double symbol0_power[2];
    double power[1200];
    int expected[1200];
    int seq;

    full_allocation(&config, ports, cfi, ports == 1 ? MQR_TX_SCHEME_SINGLE : MQR_TX_SCHEME_TXDIV, 0);
    mqr_tx_set_control(tx, 1);
    for (seq = 0; seq < 2; seq++) {
        mqr_tx_set_level(tx, levels[seq]);
        expect(mqr_tx_push(tx, &config) == seq, mqr_tx_error(tx), seq, ports);
    }

    for (seq = 0; seq < 2; seq++) {
        int i, sym, offset = 0;
        double unit = 0.0;
        for (i = 0; i < spsf; i++) {
            uint32_t sample[4];
            mqr_tx_step(tx, sample);
            stream[i] = sample[0];
        }
        for (sym = 0; sym <= cfi; sym++) {
            int cp = mqr_tx_cp_length(n_fft, 0, sym % 7);
            int k, used = 0, misplaced = 0;
            double sum = 0.0;
            for (i = 0; i < n_fft; i++) {
                re[i] = (int16_t)(stream[offset + cp + i] & 0xFFFFu);
                im[i] = (int16_t)(stream[offset + cp + i] >> 16);
            }
            mqr_tx_fft(re, im, n_fft, 0);
            for (k = 0; k < nsc; k++) {
                int bin = k < 6 * nrb ? n_fft - 6 * nrb + k : k - 6 * nrb + 1;
                expected[k] = sym == cfi;
                if (sym == 0) {
                    int reg;
                    for (reg = 0; reg < 4; reg++) {
                        int first = (6 * (cell_id % (2 * nrb)) + 6 * (reg * nrb / 2)) % nsc;
                        if (k >= first && k < first + 6 && k % 3 != cell_id % 3)
                            expected[k] = 1;
                    }
                    if (mqr_tx_crs_port(cell_id, ports, 0, 0, k) >= 0)
                        expected[k] = 1;
                }
                power[k] = re[bin] * re[bin] + im[bin] * im[bin];
                if (expected[k]) {
                    used++;
                    sum += power[k];
                }
            }
            if (sym == 0) {
                expect(used == 2 * nrb * (ports == 1 ? 1 : 2) + 16, "sparse symbol 0 RE count", used, ports);
                unit = sum / used;
                symbol0_power[seq] = unit;
            }
            for (k = 0; k < nsc; k++)
                if (expected[k] ? power[k] < 0.25 * unit : power[k] > 1e-3 * unit)
                    misplaced++;
            expect(misplaced == 0, "sparse control RE placement", sym, ports);
            offset += cp + n_fft;
        }
        mqr_tx_record_release(tx, seq);
    }
    expect(fabs(10.0 * log10(symbol0_power[1] / symbol0_power[0]) - (levels[1] - levels[0])) < 0.01,
           "subframe level", (int)levels[1], ports);
    free(stream);
    free(re);
    free(im);
    mqr_tx_free(tx);
}

int main(void)
{
    int mod;

    check_mapping();
    check_precoders();
    check_layer_mapping();

    for (mod = 0; mod < 4; mod++) {
        run_case(1, 1, MQR_TX_SCHEME_SINGLE, 1, 0, mod, 2, 9, 2);
        run_case(503, 2, MQR_TX_SCHEME_TXDIV, 1, 0, mod, 2, 4, 2);
    }
    run_case(6, 4, MQR_TX_SCHEME_TXDIV, 1, 0, 1, 2, 0, 1);

    /* spatial multiplexing over a noiseless unitary channel, decoded by zero forcing */
    run_case(2, 2, MQR_TX_SCHEME_CLSM, 1, 3, 2, 2, 1, 1);
    run_case(3, 2, MQR_TX_SCHEME_CLSM, 2, 0, 1, 2, 2, 1);
    run_case(4, 2, MQR_TX_SCHEME_CLSM, 2, 1, 3, 2, 3, 1);
    run_case(5, 2, MQR_TX_SCHEME_OLSM, 2, 0, 0, 2, 4, 1);
    run_case(7, 4, MQR_TX_SCHEME_CLSM, 1, 9, 3, 4, 5, 1);
    run_case(8, 4, MQR_TX_SCHEME_CLSM, 2, 4, 1, 4, 6, 1);
    run_case(9, 4, MQR_TX_SCHEME_CLSM, 3, 6, 2, 4, 7, 1);
    run_case(10, 4, MQR_TX_SCHEME_CLSM, 4, 14, 0, 4, 8, 1);
    run_case(11, 4, MQR_TX_SCHEME_CLSM, 4, 11, 2, 4, 0, 1);
    run_case(12, 4, MQR_TX_SCHEME_OLSM, 2, 0, 3, 4, 1, 1);
    run_case(13, 4, MQR_TX_SCHEME_OLSM, 3, 0, 1, 4, 5, 1);
    run_case(14, 4, MQR_TX_SCHEME_OLSM, 4, 0, 2, 4, 9, 1);
    check_tdd_sync(0);
    check_tdd_sync(1);
    check_pdsch_symbols();
    check_clipping();
    check_sparse_control(0, 1);
    check_sparse_control(157, 2);
    check_sparse_control(205, 1);
    printf("transmitter self test: %d failures\n", failures);
    return failures ? 1 : 0;
}
