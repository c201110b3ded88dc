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
#define NSIZE 4
#define ANTENNAS MQR_MODEL_ANTENNAS
#define LAYERS MQR_MODEL_LAYERS
#define SYMBOLS 14
#define SAMPLES 30720
/* fraction bits of the conditioned samples and of the bins, CRS REs and estimates */
#define COND_FRAC 3
#define BIN_FRAC 6
#define SHIFTS 7

/* chain v runs its first v stages in fixed point and the rest exactly */
enum { STAGE_INPUT, STAGE_OSC, STAGE_FFT, STAGE_RAMP, STAGE_CRS, STAGE_INTERP, STAGE_EQ, STAGES };

/* the exact computation of the rule: the 16-bit input, derotated by the receiver's oscillator
   phase 2πφ/2^32, and every later stage exact */
#define REFERENCE (STAGES + 1)
#define CHAINS (STAGES + 2)
/* a point whose exact computation lands this far from the transmitted point is not covered */
#define COVER_LSB 0.5
/* the chain's own error counted above this, in LSB */
#define OWN_COUNT_LSB 0.05

static const char *stage_name[STAGES] = {
    "16-bit input", "oscillator", "FFT", "ramp removal", "CRS estimate", "interpolator", "equalizer rounding",
};

static const int symbol_start[SYMBOLS] = {0,     2208,  4400,  6592,  8784,  10976, 13168,
                                          15360, 17568, 19760, 21952, 24144, 26336, 28528};

typedef struct {
    double re, im;
} cplx;

typedef struct {
    int cell_id, ports, scheme, layers, pmi, pa, pb, cfi, mod, backoff, first_sf, profile;
    /* rms per component of the input, or 0 for 12 dB below full scale */
    double level;
    int step;
} plan_t;

/* one subframe on one chain: the REs of every symbol and antenna, fixed and exact, in their data
   and crs forms; re_exp is the symbol exponent and re_shift the data RE's shift */
typedef struct {
    int32_t re_fix[SYMBOLS][ANTENNAS][NSC][2];
    int32_t crs_fix[SYMBOLS][ANTENNAS][NSC][2];
    int re_exp[SYMBOLS][ANTENNAS];
    int8_t re_shift[SYMBOLS][ANTENNAS][NSC];
    int32_t h_fix[SYMBOLS][ANTENNAS][MQR_MODEL_PORTS][2 * NRB][2];
    /* the data REs, and the CRS REs with their estimates, in double */
    mqr_exact_t *data, *crs;
} chain_t;

typedef struct {
    double sum, worst;
    long count;
} stat_t;

typedef struct {
    double error;
    int sym, sc, layer;
} worst_t;

static int16_t in_fix[ANTENNAS][SAMPLES][2];
static double in_exact[ANTENNAS][SAMPLES][2];
static chain_t chain;

static int antennas = 2;
static int fixed_count;
static int saturated_symbols;
static int exp_low, exp_high;
static long shifted_res[SHIFTS];
static uint32_t freq_word;
static int32_t word_error;
static int seed_base;

static void stat_add(stat_t *s, double e)
{
    s->sum += e * e;
    if (fabs(e) > s->worst)
        s->worst = fabs(e);
    s->count++;
}

static double stat_rms(const stat_t *s)
{
    return s->count ? sqrt(s->sum / s->count) : 0.0;
}

static int is_fixed(int stage)
{
    return fixed_count != REFERENCE ? stage < fixed_count : stage == STAGE_INPUT;
}

static double scaled(int32_t v, int e)
{
    return ldexp((double)v, e);
}

static int is_spatial(const plan_t *plan)
{
    return plan->scheme == MQR_SCHEME_CLSM || plan->scheme == MQR_SCHEME_OLSM;
}

static int ports_code_of(const plan_t *plan)
{
    return plan->ports == 1 ? 0 : plan->ports == 2 ? 1 : 2;
}

/* window, oscillator, fft and ramp removal of one symbol and antenna */
static void front(int64_t subframe_index, int sym, int rx, int backoff)
{
    static uint64_t words[NFFT];
    static double x[NFFT][2];
    static int32_t bin_re[NFFT], bin_im[NFFT];
    int cp = (sym == 0 || sym == 7) ? 160 : 144;
    int first = symbol_start[sym] + cp - backoff;
    int p, sc, e = 0;

    /* oscillator: the phase counts from the first sample of the run */
    for (p = 0; p < NFFT; p++) {
        int64_t m = subframe_index * SAMPLES + first + p;
        uint32_t phase = (uint32_t)(freq_word * (uint64_t)m);
        /* the receiver's word may miss the offset, as the acquisition leaves it */
        uint32_t received = (uint32_t)((freq_word + (uint32_t)word_error) * (uint64_t)m);

        if (is_fixed(STAGE_OSC)) {
            int32_t acc = 0;
            int search, yi, yq;
            int xi = mqr_model_fe_condition(in_fix[rx][first + p][0], 0, 0, 4096, &acc, &search);
            int xq = mqr_model_fe_condition(in_fix[rx][first + p][1], 0, 0, 4096, &acc, &search);

            mqr_model_trk_rotate(received, xi, xq, &yi, &yq);
            words[p] = mqr_model_cond_pack(yi, yq);
            x[p][0] = ldexp(yi, -COND_FRAC);
            x[p][1] = ldexp(yq, -COND_FRAC);
        } else {
            double sample[2];

            sample[0] = is_fixed(STAGE_INPUT) ? in_fix[rx][first + p][0] : in_exact[rx][first + p][0];
            sample[1] = is_fixed(STAGE_INPUT) ? in_fix[rx][first + p][1] : in_exact[rx][first + p][1];
            mqr_exact_rotate(mqr_exact_angle(fixed_count == REFERENCE ? received : phase), sample, x[p]);
        }
    }

    if (is_fixed(STAGE_FFT)) {
        e = mqr_model_fft(NSIZE, words, bin_re, bin_im);
        saturated_symbols += mqr_model_fft_saturated;
        if (e < exp_low)
            exp_low = e;
        if (e > exp_high)
            exp_high = e;
        for (p = 0; p < NFFT; p++) {
            x[p][0] = scaled(bin_re[p], e - BIN_FRAC);
            x[p][1] = scaled(bin_im[p], e - BIN_FRAC);
        }
    } else {
        mqr_exact_dft(x);
    }

    chain.re_exp[sym][rx] = e;
    if (!is_fixed(STAGE_RAMP)) {
        mqr_exact_ramp(chain.data, sym, rx, (const double (*)[2])x, backoff);
        memcpy(chain.crs->re[sym][rx], chain.data->re[sym][rx], sizeof chain.crs->re[sym][rx]);
        return;
    }
    for (sc = 0; sc < NSC; sc++) {
        int k = mqr_exact_bin(sc);
        int32_t re = bin_re[k], im = bin_im[k], crs_re = bin_re[k], crs_im = bin_im[k];
        int shift = mqr_model_rb_ramp_data(NSIZE, backoff, k, &re, &im);

        mqr_model_rb_ramp_crs(NSIZE, backoff, k, &crs_re, &crs_im);
        chain.re_fix[sym][rx][sc][0] = re;
        chain.re_fix[sym][rx][sc][1] = im;
        chain.re_shift[sym][rx][sc] = (int8_t)shift;
        chain.data->re[sym][rx][sc][0] = scaled(re, e - BIN_FRAC + shift);
        chain.data->re[sym][rx][sc][1] = scaled(im, e - BIN_FRAC + shift);
        chain.crs_fix[sym][rx][sc][0] = crs_re;
        chain.crs_fix[sym][rx][sc][1] = crs_im;
        chain.crs->re[sym][rx][sc][0] = scaled(crs_re, e - BIN_FRAC);
        chain.crs->re[sym][rx][sc][1] = scaled(crs_im, e - BIN_FRAC);
        if (fixed_count == STAGES)
            shifted_res[shift]++;
    }
}

/* least-squares estimates of the crs of one symbol */
static void estimate(const plan_t *plan, int sf, int sym)
{
    int rx, sc;

    if (!is_fixed(STAGE_CRS)) {
        mqr_exact_estimate(chain.crs, sym);
        return;
    }
    for (rx = 0; rx < antennas; rx++) {
        for (sc = 0; sc < NSC; sc++) {
            int port = mqr_model_crs_port(plan->cell_id, ports_code_of(plan), 0, sf, sym, sc);
            int m = sc / 6;
            int32_t hr, hi;

            if (port < 0)
                continue;
            mqr_model_crs_ls(plan->cell_id, 0, sf, sym, NRB, m, chain.crs_fix[sym][rx][sc][0],
                             chain.crs_fix[sym][rx][sc][1], &hr, &hi);
            chain.h_fix[sym][rx][port][m][0] = hr;
            chain.h_fix[sym][rx][port][m][1] = hi;
            chain.crs->h[sym][rx][port][m][0] = scaled(hr, chain.re_exp[sym][rx] - BIN_FRAC);
            chain.crs->h[sym][rx][port][m][1] = scaled(hi, chain.re_exp[sym][rx] - BIN_FRAC);
        }
    }
}

typedef struct {
    mqr_eq_beat_t beat;
    double y[ANTENNAS][2];
    double h[ANTENNAS][MQR_MODEL_PORTS][2];
} re_t;

/* channel of one data re from its crs symbols */
static void channel(const plan_t *plan, int sym, int sc, re_t *out)
{
    mqr_interp_in_t in;
    mqr_interp_out_t fix;
    int rx, p;

    memset(&in, 0, sizeof in);
    in.sc = sc;
    in.sym = sym;
    in.cell_id = plan->cell_id;
    in.bw = BW;
    in.ports_code = ports_code_of(plan);
    in.scheme = plan->scheme;
    in.pa = plan->pa;
    in.pb = plan->pb;
    mqr_exact_re(chain.crs, sym, sc, out->h, out->y);
    for (rx = 0; rx < antennas; rx++) {
        out->y[rx][0] = chain.data->re[sym][rx][sc][0];
        out->y[rx][1] = chain.data->re[sym][rx][sc][1];
        out->beat.y_re[rx] = chain.re_fix[sym][rx][sc][0];
        out->beat.y_im[rx] = chain.re_fix[sym][rx][sc][1];
        out->beat.y_exp[rx] = chain.re_exp[sym][rx] - BIN_FRAC + chain.re_shift[sym][rx][sc];
    }
    out->beat.noise = 0;
    if (!is_fixed(STAGE_INTERP))
        return;

    for (p = 0; p < plan->ports; p++) {
        mqr_interp_taps_t *taps = &in.taps[p];
        int t;

        mqr_model_interp_taps(p / 2, 0, SYMBOLS, 0, sym, MQR_INTERP_EXTRAPOLATE, taps);
        for (t = 0; t < taps->count; t++) {
            int source = taps->sym[t];
            int k0 = mqr_model_interp_k0(p, plan->cell_id, 0, source);
            int m, tt, d;

            mqr_model_interp_bracket(NRB, k0, sc, &m, &tt, &d);
            for (rx = 0; rx < antennas; rx++) {
                in.exp[rx][p][t] = chain.re_exp[source][rx] - BIN_FRAC;
                in.h0_re[rx][p][t] = chain.h_fix[source][rx][p][m][0];
                in.h0_im[rx][p][t] = chain.h_fix[source][rx][p][m][1];
                in.h1_re[rx][p][t] = chain.h_fix[source][rx][p][m + 1][0];
                in.h1_im[rx][p][t] = chain.h_fix[source][rx][p][m + 1][1];
            }
        }
    }
    mqr_model_interp(&in, antennas, &fix);
    for (rx = 0; rx < antennas; rx++) {
        out->beat.h_exp[rx] = fix.h_exp[rx];
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            out->beat.h_re[rx][p] = fix.h_re[rx][p];
            out->beat.h_im[rx][p] = fix.h_im[rx][p];
            out->h[rx][p][0] = scaled(fix.h_re[rx][p], fix.h_exp[rx]);
            out->h[rx][p][1] = scaled(fix.h_im[rx][p], fix.h_exp[rx]);
        }
    }
}

static double level(int bits, int q, int offset)
{
    int c[4] = {0}, j;

    for (j = 0; j < q; j++)
        c[j] = (bits >> (2 * j + offset)) & 1;
    return mqr_model_level(q, c);
}

typedef struct {
    stat_t total, stage;
} result_t;

static double point_lsb;

static void merge(result_t *into, const result_t *from)
{
    into->total.sum += from->total.sum;
    into->total.count += from->total.count;
    if (from->total.worst > into->total.worst)
        into->total.worst = from->total.worst;
    into->stage.sum += from->stage.sum;
    into->stage.count += from->stage.count;
    if (from->stage.worst > into->stage.worst)
        into->stage.worst = from->stage.worst;
}

static void print_table(const char *title, const result_t *rows)
{
    int v;

    printf("%s\n", title);
    printf("%-28s %10s %10s %10s %10s\n", "fixed-point stages", "added rms", "added max", "total rms", "total max");
    printf("%-28s %10s %10s %10.3f %10.3f\n", "none (exact chain)", "", "", stat_rms(&rows[0].total),
           rows[0].total.worst);
    for (v = 1; v <= STAGES; v++) {
        char label[64];

        snprintf(label, sizeof label, "+ %s", stage_name[v - 1]);
        printf("%-28s %10.3f %10.3f %10.3f %10.3f\n", label, stat_rms(&rows[v].stage), rows[v].stage.worst,
               stat_rms(&rows[v].total), rows[v].total.worst);
    }
}

/* one layer point against its transmitted point */
static void judge(const mqr_tx_group *g, int layer, int index, cplx x, const cplx *previous, result_t *result,
                  worst_t *worst)
{
    int q = g->nbits[layer] / 2;
    double norm = sqrt(q == 1 ? 2.0 : q == 2 ? 10.0 : q == 3 ? 42.0 : 170.0);
    double ei = (x.re - level(g->bits[layer], q, 0) / norm) * point_lsb;
    double eq = (x.im - level(g->bits[layer], q, 1) / norm) * point_lsb;
    double error = fabs(ei) > fabs(eq) ? fabs(ei) : fabs(eq);

    stat_add(&result->total, ei);
    stat_add(&result->total, eq);
    if (error > worst->error) {
        worst->error = error;
        worst->sym = g->sym;
        worst->sc = g->sc;
        worst->layer = layer;
    }
    if (getenv("MQR_BUDGET_TRACE") && error > atof(getenv("MQR_BUDGET_TRACE")))
        printf("trace chain %d sym %d sc %d layer %d: got (%.4f, %.4f) error (%.2f, %.2f) LSB\n", fixed_count, g->sym,
               g->sc, layer, x.re, x.im, ei, eq);
    if (previous) {
        stat_add(&result->stage, (x.re - previous[LAYERS * index + layer].re) * point_lsb);
        stat_add(&result->stage, (x.im - previous[LAYERS * index + layer].im) * point_lsb);
    }
}

/* every data re of one subframe on the current chain; previous holds the chain it is compared with */
static void run_subframe(mqr_tx *tx, int seq, const plan_t *plan, cplx *points, const cplx *previous,
                         result_t *result, worst_t *worst)
{
    int sf = (plan->first_sf + seq) % 10;
    int groups = mqr_tx_record_groups(tx, seq);
    int ports_code = ports_code_of(plan);
    int sym, rx, index, k;

    for (k = 0; k < 2; k++) {
        mqr_exact_t *e = k ? chain.crs : chain.data;

        e->cell_id = plan->cell_id;
        e->sf = sf;
        e->nsym = SYMBOLS;
        e->ports = plan->ports;
        e->scheme = plan->scheme;
        e->layers = plan->layers;
        e->pmi = plan->pmi;
        e->pa = plan->pa;
        e->pb = plan->pb;
        e->antennas = antennas;
    }
    for (sym = 0; sym < SYMBOLS; sym++)
        for (rx = 0; rx < antennas; rx++)
            front(seq, sym, rx, plan->backoff);
    for (sym = 0; sym < SYMBOLS; sym++)
        if (mqr_model_crs_group(ports_code, 0, sym) >= 0)
            estimate(plan, sf, sym);

    for (index = 0; index < groups; index++) {
        const mqr_tx_group *group = mqr_tx_record_group(tx, seq, index);
        re_t r0, r1;
        cplx x[LAYERS];
        int n;

        channel(plan, group->sym, group->sc, &r0);
        if (is_spatial(plan)) {
            if (is_fixed(STAGE_EQ)) {
                int32_t xr[LAYERS], xi[LAYERS];
                uint32_t sinr[LAYERS];

                mqr_model_eq_spatial(&r0.beat, antennas, plan->scheme, ports_code, plan->layers - 1, plan->pmi,
                                     index, xr, xi, sinr);
                for (n = 0; n < plan->layers; n++) {
                    x[n].re = ldexp(xr[n], -MQR_MODEL_EQ_FRAC);
                    x[n].im = ldexp(xi[n], -MQR_MODEL_EQ_FRAC);
                }
            } else {
                double w_re[4][4], w_im[4][4], xe[LAYERS][2];

                mqr_tx_precoder(plan->ports, plan->scheme, plan->layers, plan->pmi, index, w_re, w_im);
                mqr_exact_spatial(antennas, plan->ports, plan->layers, (const double (*)[MQR_MODEL_PORTS][2])r0.h,
                                  (const double (*)[2])r0.y, (const double (*)[4])w_re, (const double (*)[4])w_im,
                                  xe);
                for (n = 0; n < plan->layers; n++) {
                    x[n].re = xe[n][0];
                    x[n].im = xe[n][1];
                }
            }
            for (n = 0; n < plan->layers; n++) {
                judge(group, n, index, x[n], previous, result, worst);
                points[LAYERS * index + n] = x[n];
            }
            continue;
        }

        if (plan->ports > 1) {
            const mqr_tx_group *second = mqr_tx_record_group(tx, seq, index + 1);
            int port_a, port_b;

            mqr_exact_pair_ports(plan->ports, index, &port_a, &port_b);
            channel(plan, second->sym, second->sc, &r1);
            if (is_fixed(STAGE_EQ)) {
                int32_t f0[2], f1[2];
                uint32_t sinr;

                mqr_model_eq_pair(&r0.beat, &r1.beat, antennas, port_a, port_b, f0, f1, &sinr);
                x[0].re = ldexp(f0[0], -MQR_MODEL_EQ_FRAC);
                x[0].im = ldexp(f0[1], -MQR_MODEL_EQ_FRAC);
                x[1].re = ldexp(f1[0], -MQR_MODEL_EQ_FRAC);
                x[1].im = ldexp(f1[1], -MQR_MODEL_EQ_FRAC);
            } else {
                double x0[2], x1[2];

                mqr_exact_pair(antennas, (const double (*)[MQR_MODEL_PORTS][2])r0.h, (const double (*)[2])r0.y,
                               (const double (*)[MQR_MODEL_PORTS][2])r1.h, (const double (*)[2])r1.y, port_a, port_b,
                               x0, x1);
                x[0].re = x0[0];
                x[0].im = x0[1];
                x[1].re = x1[0];
                x[1].im = x1[1];
            }
            for (n = 0; n < 2; n++) {
                judge(mqr_tx_record_group(tx, seq, index + n), 0, index + n, x[n], previous, result, worst);
                points[LAYERS * (index + n)] = x[n];
            }
            index++;
        } else {
            if (is_fixed(STAGE_EQ)) {
                int32_t f0[2];
                uint32_t sinr;

                mqr_model_eq_mrc(&r0.beat, antennas, f0, &sinr);
                x[0].re = ldexp(f0[0], -MQR_MODEL_EQ_FRAC);
                x[0].im = ldexp(f0[1], -MQR_MODEL_EQ_FRAC);
            } else {
                double x0[2];

                mqr_exact_mrc(antennas, (const double (*)[MQR_MODEL_PORTS][2])r0.h, (const double (*)[2])r0.y, x0);
                x[0].re = x0[0];
                x[0].im = x0[1];
            }
            judge(group, 0, index, x[0], previous, result, worst);
            points[LAYERS * index] = x[0];
        }
    }
}

/* the data subframe (seq 1) of a plan at a backoff from full scale; returns the input's rms */
static mqr_tx *transmit(const plan_t *plan, int seed, double backoff_db, double *rms, int *peak, double *peak_exact)
{
    mqr_tx_channel channel_cfg = {0.0, 0.0, 0.0, MQR_TX_NO_NOISE, 12.0, MQR_TX_CHANNEL_FLAT};
    mqr_tx_subframe sub;
    mqr_tx *tx = mqr_tx_new(seed, BW, 0, plan->cell_id, antennas, plan->first_sf);
    uint32_t samples[MQR_TX_MAX_RX];
    double energy = 0.0;
    int64_t n;
    int c;

    channel_cfg.cfo_hz = (double)(int32_t)freq_word * 30.72e6 / 4294967296.0;
    channel_cfg.backoff_db = backoff_db;
    channel_cfg.profile = plan->profile;
    mqr_tx_set_channel(tx, &channel_cfg);
    memset(&sub, 0, sizeof sub);
    sub.ports = plan->ports;
    sub.cfi = plan->cfi;
    sub.scheme = plan->scheme;
    sub.layers = plan->layers;
    sub.mod[0] = sub.mod[1] = plan->mod;
    sub.pmi = plan->pmi;
    sub.pa = plan->pa;
    sub.pb = plan->pb;
    sub.rb[0] = sub.rb[1] = sub.rb[2] = 0xffffffffu;
    sub.rb[3] = 0xfu;
    /* one subframe ahead, so the data subframe is seq 1 */
    mqr_tx_push(tx, &sub);
    if (mqr_tx_push(tx, &sub) != 1) {
        fprintf(stderr, "transmitter refused a subframe: %s\n", mqr_tx_error(tx));
        exit(1);
    }
    *peak = 0;
    *peak_exact = 0.0;
    for (n = 0; n < 2 * SAMPLES; n++) {
        mqr_tx_step(tx, samples);
        /* the subframe ahead is sent at the same level and must not clip either */
        for (c = 0; c < antennas; c++) {
            double re, im;

            mqr_tx_exact(tx, c, &re, &im);
            *peak_exact = fmax(*peak_exact, fmax(fabs(re), fabs(im)));
        }
        if (n < SAMPLES)
            continue;
        for (c = 0; c < antennas; c++) {
            int16_t i = (int16_t)(samples[c] & 0xffff), q = (int16_t)(samples[c] >> 16);
            int magnitude = abs(i) > abs(q) ? abs(i) : abs(q);

            in_fix[c][n - SAMPLES][0] = i;
            in_fix[c][n - SAMPLES][1] = q;
            mqr_tx_exact(tx, c, &in_exact[c][n - SAMPLES][0], &in_exact[c][n - SAMPLES][1]);
            energy += in_exact[c][n - SAMPLES][0] * in_exact[c][n - SAMPLES][0] +
                      in_exact[c][n - SAMPLES][1] * in_exact[c][n - SAMPLES][1];
            if (magnitude > *peak)
                *peak = magnitude;

        }
    }
    *rms = sqrt(energy / (2.0 * antennas * SAMPLES));
    return tx;
}

#define MAX_PLANS 64
#define LEVELS 8
/* the word that the acquisition leaves on a channel without offset */
#define ACQUISITION_WORD 32
/* the unrounded peak aimed at where the rms alone would pass 30,000 */
#define PEAK_AIM 29990.0

static const char *scheme_name(int scheme)
{
    return scheme == MQR_SCHEME_SINGLE ? "single" : scheme == MQR_SCHEME_TXDIV ? "SFBC" :
           scheme == MQR_SCHEME_CLSM   ? "closed loop" :
                                         "open loop";
}

/* the rule over one subframe: covered points, against the exact computation of the same samples */
typedef struct {
    long covered, uncovered, covered_over, own_above, other_word;
    double covered_worst, exact_worst, word_worst;
    stat_t own;
} rule_t;

/* fixed: every stage fixed; upstream: every stage ahead of the equalizer fixed and the equalizer
   exact, whose distance from the exact computation is the chain's own error ahead of the word */
static void rule_subframe(mqr_tx *tx, int seq, const cplx *fixed, const cplx *upstream, const cplx *exact,
                          rule_t *r)
{
    int groups = mqr_tx_record_groups(tx, seq);
    int index, layer;

    for (index = 0; index < groups; index++) {
        const mqr_tx_group *g = mqr_tx_record_group(tx, seq, index);

        for (layer = 0; layer < g->layers; layer++) {
            int q = g->nbits[layer] / 2;
            double norm = sqrt(q == 1 ? 2.0 : q == 2 ? 10.0 : q == 3 ? 42.0 : 170.0);
            double want_re = level(g->bits[layer], q, 0) / norm, want_im = level(g->bits[layer], q, 1) / norm;
            const cplx *x = &fixed[LAYERS * index + layer], *e = &exact[LAYERS * index + layer];
            const cplx *u = &upstream[LAYERS * index + layer];
            double error = fmax(fabs(x->re - want_re), fabs(x->im - want_im)) * point_lsb;
            double distance = fmax(fabs(e->re - want_re), fabs(e->im - want_im)) * point_lsb;
            double own_re = (u->re - e->re) * point_lsb, own_im = (u->im - e->im) * point_lsb;
            double word = fmax(fabs(x->re * point_lsb - floor(e->re * point_lsb + 0.5)),
                               fabs(x->im * point_lsb - floor(e->im * point_lsb + 0.5)));

            if (word > 0.0)
                r->other_word++;
            if (word > r->word_worst)
                r->word_worst = word;
            stat_add(&r->own, own_re);
            stat_add(&r->own, own_im);
            r->own_above += (fabs(own_re) > OWN_COUNT_LSB) + (fabs(own_im) > OWN_COUNT_LSB);
            if (distance > r->exact_worst)
                r->exact_worst = distance;
            if (distance < COVER_LSB) {
                r->covered++;
                if (error > r->covered_worst)
                    r->covered_worst = error;
                if (error > 1.0) {
                    r->covered_over++;
                    printf("covered point beyond 1 LSB: symbol %d subcarrier %d layer %d, %.3f LSB off, exact "
                           "computation %.3f LSB off\n",
                           g->sym, g->sc, layer, error, distance);
                }
            } else {
                r->uncovered++;
                if (error > 1.0)
                    printf("not covered by the rule: symbol %d subcarrier %d layer %d, %.3f LSB off, exact "
                           "computation %.3f LSB off\n",
                           g->sym, g->sc, layer, error, distance);
            }
        }
    }
}

static void rule_merge(rule_t *into, const rule_t *from)
{
    into->covered += from->covered;
    into->uncovered += from->uncovered;
    into->covered_over += from->covered_over;
    into->own_above += from->own_above;
    into->other_word += from->other_word;
    into->word_worst = fmax(into->word_worst, from->word_worst);
    into->covered_worst = fmax(into->covered_worst, from->covered_worst);
    into->exact_worst = fmax(into->exact_worst, from->exact_worst);
    into->own.sum += from->own.sum;
    into->own.count += from->own.count;
    into->own.worst = fmax(into->own.worst, from->own.worst);
}

/* a spatial plan of four ports over the unitary channel at backoff 4 */
static void spatial_plan(plan_t *plan, int index, int scheme, int layers, int pmi, int cfi, int pa, int pb)
{
    plan->scheme = scheme;
    plan->layers = layers;
    plan->pmi = pmi;
    plan->cfi = cfi;
    plan->pa = pa;
    plan->pb = pb;
    plan->ports = 4;
    plan->mod = 3;
    plan->backoff = 4;
    plan->cell_id = (85 * index) % 504;
    plan->first_sf = index % 10;
    plan->profile = MQR_TX_CHANNEL_UNITARY;
}

int main(int argc, char **argv)
{
    static const int port_counts[3] = {1, 2, 4};
    static const int backoffs[2][4] = {{0, 16, 72, 144}, {72, 144, 0, 16}};
    static const int cells[2] = {0, 503};
    /* scheme, layers, pmi, cfi, pa, pb */
    static const int spatial_cases[8][6] = {
        {MQR_SCHEME_CLSM, 3, 0, 1, 7, 2},  {MQR_SCHEME_OLSM, 4, 0, 1, 7, 2}, {MQR_SCHEME_OLSM, 2, 0, 1, 4, 3},
        {MQR_SCHEME_OLSM, 2, 0, 2, 7, 1},  {MQR_SCHEME_CLSM, 2, 9, 1, 4, 1}, {MQR_SCHEME_CLSM, 2, 13, 2, 4, 2},
        {MQR_SCHEME_CLSM, 3, 8, 1, 7, 1},  {MQR_SCHEME_OLSM, 4, 0, 1, 7, 1},
    };
    /* the full-level cases: closed loop with 3 layers and open loop with 4 or 2 by turns; layers,
       pmi (-1 drawn), cfi, pb; the first five landed beyond 1 LSB on the chain with 16-bit samples */
    static const int full_cases[24][4] = {
        {3, 3, 1, 1},  {4, 0, 1, 3},  {3, 10, 1, 3}, {4, 0, 1, 2},  {3, -1, 2, 0},  {2, 0, 2, 1},
        {3, 3, 2, 1},  {4, 0, 2, 0},  {3, 2, 2, 3},  {2, 0, 1, 2},  {3, -1, 1, 0},  {4, 0, 2, 1},
        {3, -1, 1, 2}, {2, 0, 1, 3},  {3, -1, 2, 2}, {4, 0, 2, 3},  {3, -1, 1, 3},  {2, 0, 2, 0},
        {3, -1, 2, 1}, {4, 0, 1, 0},  {3, -1, 1, 1}, {2, 0, 2, 2},  {3, -1, 2, 3},  {4, 0, 1, 1},
    };
    static const double full_levels[2] = {3500.0, 6000.0};
    int spatial = 0, full = 0;
    double cfo_hz;
    plan_t plans[MAX_PLANS];
    int num_plans = 0;
    result_t result[CHAINS], unclipped[CHAINS], subframe[CHAINS];
    worst_t worst[CHAINS][MAX_PLANS];
    rule_t rules[MAX_PLANS], rule_all;
    int saturated[MAX_PLANS], exponents[MAX_PLANS][2], peaks[MAX_PLANS];
    double levels[MAX_PLANS];
    int64_t clipped = 0;
    uint32_t draw = 12345;
    int e, t, c, p, m, v;

    if (argc > 1 && (strcmp(argv[1], "sfbc") == 0 || strcmp(argv[1], "spatial") == 0 || strcmp(argv[1], "full") == 0)) {
        spatial = strcmp(argv[1], "spatial") == 0;
        full = strcmp(argv[1], "full") == 0;
        argc--;
        argv++;
    }
    cfo_hz = argc > 1 ? atof(argv[1]) : 0.0;
    word_error = argc > 2 ? atoi(argv[2]) : 0;
    seed_base = argc > 3 ? atoi(argv[3]) : 1000;
    point_lsb = ldexp(1.0, MQR_MODEL_EQ_FRAC);
    freq_word = (uint32_t)(int32_t)floor(cfo_hz * 4294967296.0 / 30.72e6 + 0.5);
    chain.data = mqr_exact_new();
    chain.crs = mqr_exact_new();
    if (!chain.data || !chain.crs) {
        fprintf(stderr, "no memory for the exact computation\n");
        return 1;
    }
    memset(result, 0, sizeof result);
    memset(unclipped, 0, sizeof unclipped);
    memset(worst, 0, sizeof worst);
    memset(plans, 0, sizeof plans);
    memset(rules, 0, sizeof rules);
    memset(&rule_all, 0, sizeof rule_all);

    if (spatial) {
        /* four-port spatial multiplexing of 256QAM over a unitary channel, every case at eight levels */
        antennas = 4;
        for (c = 0; c < 8; c++)
            for (m = 0; m < LEVELS; m++) {
                plan_t *plan = &plans[num_plans];

                spatial_plan(plan, num_plans, spatial_cases[c][0], spatial_cases[c][1], spatial_cases[c][2],
                             spatial_cases[c][3], spatial_cases[c][4], spatial_cases[c][5]);
                plan->level = 3400.0 * pow(10.0, -1.2 * (m - 2) / 20.0);
                plan->step = m;
                num_plans++;
            }
    } else if (full) {
        /* the same cases at 3,500 rms and aimed at 6,000, each lowered where a peak would pass 30,000.
           On a channel without offset the acquisition of the top-level tests takes the angle 1
           (2^-16 turn) and leaves the word at 32, which the receiver's word keeps here. */
        antennas = 4;
        word_error += ACQUISITION_WORD;
        for (m = 0; m < 2; m++)
            for (c = 0; c < 24; c++) {
                plan_t *plan = &plans[num_plans];
                int layers = full_cases[c][0], pmi = full_cases[c][1];

                if (pmi < 0) {
                    draw = draw * 1103515245u + 12345u;
                    pmi = (int)((draw >> 16) & 15);
                }
                spatial_plan(plan, num_plans, layers == 3 ? MQR_SCHEME_CLSM : MQR_SCHEME_OLSM, layers,
                             layers == 3 ? pmi : 0, full_cases[c][2], 7, full_cases[c][3]);
                plan->level = full_levels[m];
                plan->step = m;
                num_plans++;
            }
    } else {
        /* the subframes of the two flat-channel tests */
        for (c = 0; c < 2; c++)
            for (p = 0; p < 3; p++)
                for (m = 0; m < 4; m++) {
                    plan_t *plan = &plans[num_plans];

                    plan->cell_id = cells[c];
                    plan->ports = port_counts[p];
                    plan->scheme = plan->ports == 1 ? MQR_SCHEME_SINGLE : MQR_SCHEME_TXDIV;
                    plan->layers = 1;
                    plan->cfi = 2;
                    plan->pa = 4;
                    plan->pb = plan->ports == 1 ? 0 : 1;
                    plan->mod = m;
                    plan->backoff = backoffs[c][(p + m) % 4];
                    plan->first_sf = (9 + num_plans) % 10;
                    plan->profile = MQR_TX_CHANNEL_FLAT;
                    num_plans++;
                }
    }

    for (t = 0; t < num_plans; t++) {
        const plan_t *plan = &plans[t];
        static cplx points[CHAINS][NSC * SYMBOLS * LAYERS];
        double backoff_db = 12.0, peak_exact;
        mqr_tx *tx;

        tx = transmit(plan, seed_base + t, backoff_db, &levels[t], &peaks[t], &peak_exact);
        if (plan->level > 0.0) {
            /* a noiseless channel is linear, so one correction lands on the level */
            double gain = plan->level / levels[t];

            if (full && peak_exact * gain > PEAK_AIM)
                gain = PEAK_AIM / peak_exact;
            backoff_db -= 20.0 * log10(gain);
            mqr_tx_free(tx);
            tx = transmit(plan, seed_base + t, backoff_db, &levels[t], &peaks[t], &peak_exact);
        }
        clipped += mqr_tx_clipped(tx);

        memset(subframe, 0, sizeof subframe);
        for (v = 0; v < CHAINS; v++) {
            fixed_count = v;
            saturated_symbols = 0;
            exp_low = 1000;
            exp_high = -1000;
            run_subframe(tx, 1, plan, points[v], v && v <= STAGES ? points[v - 1] : NULL, &subframe[v],
                         &worst[v][t]);
            if (v == STAGES) {
                saturated[t] = saturated_symbols;
                exponents[t][0] = exp_low;
                exponents[t][1] = exp_high;
            }
        }
        for (v = 0; v < CHAINS; v++) {
            merge(&result[v], &subframe[v]);
            if (saturated[t] == 0)
                merge(&unclipped[v], &subframe[v]);
        }
        rule_subframe(tx, 1, points[STAGES], points[STAGE_EQ], points[REFERENCE], &rules[t]);
        rule_merge(&rule_all, &rules[t]);
        mqr_tx_free(tx);
    }

    printf("equalized-point error of a noiseless flat channel, LSB of 2^-%d\n", MQR_MODEL_EQ_FRAC);
    if (spatial) {
        printf("20 MHz, normal CP, %d receive antennas, 4 ports over a unitary channel, 256QAM on every RB,\n",
               antennas);
        printf("NSYM 14, backoff 4, eight cases each at eight input levels from 4480 to 1700 rms in 1.2 dB steps,\n");
    } else if (full) {
        printf("20 MHz, normal CP, %d receive antennas, 4 ports over a unitary channel, 256QAM on every RB,\n",
               antennas);
        printf("NSYM 14, backoff 4, P_A +3 dB, 24 cases at 3500 rms and aimed at 6000 rms, peaks below 30000,\n");
    } else {
        printf("20 MHz, normal CP, %d receive antennas, cells 0 and 503, 1, 2 and 4 ports, QPSK to 256QAM,\n",
               antennas);
        printf("backoffs 0, 16, 72 and 144,\n");
    }
    printf("frequency offset %.1f Hz (word %d), receiver's word %d\n",
           (double)(int32_t)freq_word * 30.72e6 / 4294967296.0, (int32_t)freq_word,
           (int32_t)(freq_word + (uint32_t)word_error));
    printf("each row runs one more stage in fixed point, from the input on;\n");
    printf("'added' compares each point with the row above, 'total' with the transmitted point\n\n");
    print_table("every subframe", result);
    e = 0;
    for (t = 0; t < num_plans; t++)
        e += saturated[t] == 0;
    printf("\n");
    print_table(e == num_plans ? "every subframe, none has a clipped FFT symbol" :
                                 "only the subframes without a clipped FFT symbol", unclipped);

    printf("\nexact computation of the rule (16-bit input, the receiver's oscillator phase, every later stage\n");
    printf("exact): %.3f LSB rms, %.3f LSB worst from the transmitted points\n", stat_rms(&result[REFERENCE].total),
           result[REFERENCE].total.worst);
    printf("the chain's own error against it, every stage ahead of the equalizer fixed and the equalizer exact:\n");
    printf("%.4f LSB rms, %.3f LSB worst, %ld of %ld components above %.2f LSB\n", stat_rms(&rule_all.own),
           rule_all.own.worst, rule_all.own_above, rule_all.own.count, OWN_COUNT_LSB);
    printf("every stage fixed against the exact computation rounded into the word: %ld of %ld points on another\n",
           rule_all.other_word, rule_all.covered + rule_all.uncovered);
    printf("word, the farthest %.0f LSB away\n", rule_all.word_worst);
    printf("layer points covered by the rule (exact computation within %.1f LSB): %ld, not covered: %ld;\n",
           COVER_LSB, rule_all.covered, rule_all.uncovered);
    printf("worst covered point %.3f LSB, covered points beyond 1 LSB: %ld, worst exact distance %.3f LSB\n",
           rule_all.covered_worst, rule_all.covered_over, rule_all.exact_worst);

    printf("\ndata REs with shift 0 to %d, every stage fixed:", SHIFTS - 1);
    for (m = 0; m < SHIFTS; m++)
        printf(" %ld", shifted_res[m]);
    printf("\n");
    printf("\nworst point per subframe (symbol, subcarrier, layer): every stage fixed, and the 16-bit input alone;\n");
    printf("then the worst covered point, the points not covered and the worst exact distance\n");
    for (t = 0; t < num_plans; t++) {
        const plan_t *plan = &plans[t];

        if (spatial || full)
            printf("%-11s %d layers PMI %2d CFI %d P_A %d P_B %d cell %3d rms %4.0f peak %5d exp %d..%d: ",
                   scheme_name(plan->scheme), plan->layers, plan->pmi, plan->cfi, plan->pa, plan->pb, plan->cell_id,
                   levels[t], peaks[t], exponents[t][0], exponents[t][1]);
        else
            printf("cell %3d, %d port%s, mod %d, backoff %3d: ", plan->cell_id, plan->ports,
                   plan->ports == 1 ? " " : "s", plan->mod, plan->backoff);
        printf("%6.3f (%2d, %4d, %d), %6.3f (%2d, %4d, %d) LSB, %2d of %d FFT symbols saturated; %6.3f LSB, %ld, "
               "%6.3f LSB\n",
               worst[STAGES][t].error, worst[STAGES][t].sym, worst[STAGES][t].sc, worst[STAGES][t].layer,
               worst[STAGE_INPUT + 1][t].error, worst[STAGE_INPUT + 1][t].sym, worst[STAGE_INPUT + 1][t].sc,
               worst[STAGE_INPUT + 1][t].layer, saturated[t], SYMBOLS * antennas, rules[t].covered_worst,
               rules[t].uncovered, rules[t].exact_worst);
    }
    e = 0;
    for (t = 0; t < num_plans; t++)
        if (worst[STAGES][t].error > 1.0)
            e++;
    printf("%d of %d subframes with a point over 1 LSB, %ld covered points over 1 LSB\n", e, num_plans,
           rule_all.covered_over);

    if (spatial || full) {
        int steps = spatial ? LEVELS : 2;

        printf("\nper input level: worst point with every stage fixed, with every stage ahead of the\n");
        printf("equalizer fixed, and with the 16-bit input alone; the worst covered point, the points not\n");
        printf("covered and subframes with a point over 1 LSB\n");
        for (m = 0; m < steps; m++) {
            double rms = 0.0, fixed = 0.0, upstream = 0.0, input = 0.0, covered = 0.0, low = 1e9, high = 0.0;
            long uncovered = 0;
            int over = 0, count = 0;

            for (t = 0; t < num_plans; t++) {
                if (plans[t].step != m)
                    continue;
                rms += levels[t];
                low = fmin(low, levels[t]);
                high = fmax(high, levels[t]);
                count++;
                fixed = fmax(fixed, worst[STAGES][t].error);
                upstream = fmax(upstream, worst[STAGE_EQ][t].error);
                input = fmax(input, worst[STAGE_INPUT + 1][t].error);
                covered = fmax(covered, rules[t].covered_worst);
                uncovered += rules[t].uncovered;
                over += worst[STAGES][t].error > 1.0;
            }
            printf("rms %4.0f (%4.0f to %4.0f): %6.3f %6.3f %6.3f LSB; %6.3f LSB, %ld; %d of %d over 1 LSB\n",
                   rms / count, low, high, fixed, upstream, input, covered, uncovered, over, count);
        }
    }
    printf("input components clipped at 16 bits: %lld\n", (long long)clipped);

    /* the exact chain must give the transmitted points back, or the table measures the driver */
    if (result[0].total.worst > 1e-3 || result[STAGES].total.count == 0) {
        printf("exact chain off by %.2e LSB: the driver is wrong\n", result[0].total.worst);
        return 1;
    }
    if (clipped) {
        printf("the input clipped, so the channel is not the flat channel of the budget\n");
        return 1;
    }
    if (rule_all.covered_over) {
        printf("every stage fixed: %ld covered points beyond 1 LSB\n", rule_all.covered_over);
        return 1;
    }
    return 0;
}
