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
#define RX 2
#define SYMBOLS 14
#define SAMPLES 30720

/* chain v runs its first v stages in fixed point and the rest exactly */
enum { STAGE_INPUT, STAGE_OSC, STAGE_FFT, STAGE_RAMP, STAGE_CRS, STAGE_INTERP, STAGE_EQ, STAGES };

static const char *stage_name[STAGES] = {
    "16-bit input", "oscillator", "FFT", "ramp removal", "CRS estimate", "interpolator", "equalizer rounding",
};

static const int symbol_start[SYMBOLS] = {0,     2208,  4400,  6592,  8784,  10976, 13168,
                                          15360, 17568, 19760, 21952, 24144, 26336, 28528};

typedef struct {
    double re, im;
} cplx;

typedef struct {
    int cell_id, ports, mod, backoff, first_sf;
} plan_t;

/* one subframe on one chain: the REs of every symbol and antenna, fixed and exact, in their data
   and crs forms; re_exp is the symbol exponent and re_shift the data RE's shift */
typedef struct {
    int32_t re_fix[SYMBOLS][RX][NSC][2];
    int32_t crs_fix[SYMBOLS][RX][NSC][2];
    int re_exp[SYMBOLS][RX];
    int re_shift[SYMBOLS][RX][NSC];
    cplx re[SYMBOLS][RX][NSC];
    cplx crs[SYMBOLS][RX][NSC];
    int32_t h_fix[SYMBOLS][RX][MQR_MODEL_PORTS][2 * NRB][2];
    cplx h[SYMBOLS][RX][MQR_MODEL_PORTS][2 * NRB];
} chain_t;

typedef struct {
    double sum, worst;
    long count;
} stat_t;

static int16_t in_fix[RX][SAMPLES][2];
static double in_exact[RX][SAMPLES][2];
static chain_t chain;

static int fixed_count;
static int saturated_symbols;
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
    return stage < fixed_count;
}

static double scaled(int32_t v, int e)
{
    return ldexp((double)v, e);
}

/* in-place radix-2 dft, X[k] = sum x[p] e^(-j2πpk/N) */
static void dft(cplx *x, int n)
{
    int i, j, len;

    for (i = 1, j = 0; i < n; i++) {
        int bit = n >> 1;

        for (; j & bit; bit >>= 1)
            j ^= bit;
        j ^= bit;
        if (i < j) {
            cplx t = x[i];

            x[i] = x[j];
            x[j] = t;
        }
    }
    for (len = 2; len <= n; len <<= 1) {
        for (i = 0; i < n; i += len) {
            for (j = 0; j < len / 2; j++) {
                double angle = -2.0 * M_PI * j / len;
                cplx w = {cos(angle), sin(angle)};
                cplx u = x[i + j];
                cplx v = x[i + j + len / 2];
                cplx t = {v.re * w.re - v.im * w.im, v.re * w.im + v.im * w.re};

                x[i + j].re = u.re + t.re;
                x[i + j].im = u.im + t.im;
                x[i + j + len / 2].re = u.re - t.re;
                x[i + j + len / 2].im = u.im - t.im;
            }
        }
    }
}

static int bin_of(int sc)
{
    return sc < NSC / 2 ? NFFT - NSC / 2 + sc : sc - NSC / 2 + 1;
}

/* window, oscillator, fft and ramp removal of one symbol and antenna */
static void front(int64_t subframe_index, int sym, int rx, int backoff)
{
    static uint32_t words[NFFT];
    static cplx x[NFFT];
    static int32_t bin_re[NFFT], bin_im[NFFT];
    int cp = (sym == 0 || sym == 7) ? 160 : 144;
    int first = symbol_start[sym] + cp - backoff;
    int p, sc, e = 0;

    /* oscillator: the phase counts from the first sample of the run */
    for (p = 0; p < NFFT; p++) {
        int64_t m = subframe_index * SAMPLES + first + p;
        uint32_t phase = (uint32_t)(freq_word * (uint64_t)m);

        /* the receiver's word may miss the offset, as the acquisition leaves it */
        if (is_fixed(STAGE_OSC)) {
            uint32_t received = (uint32_t)((freq_word + (uint32_t)word_error) * (uint64_t)m);
            int yi, yq;

            mqr_model_trk_rotate(received, in_fix[rx][first + p][0], in_fix[rx][first + p][1], &yi, &yq);
            words[p] = (uint32_t)(yi & 0xffff) | ((uint32_t)(yq & 0xffff) << 16);
            x[p].re = yi;
            x[p].im = yq;
        } else {
            double angle = -2.0 * M_PI * (double)phase / 4294967296.0;
            double xi = is_fixed(STAGE_INPUT) ? in_fix[rx][first + p][0] : in_exact[rx][first + p][0];
            double xq = is_fixed(STAGE_INPUT) ? in_fix[rx][first + p][1] : in_exact[rx][first + p][1];

            x[p].re = xi * cos(angle) - xq * sin(angle);
            x[p].im = xi * sin(angle) + xq * cos(angle);
        }
    }

    if (is_fixed(STAGE_FFT)) {
        e = mqr_model_fft(NSIZE, words, bin_re, bin_im);
        saturated_symbols += mqr_model_fft_saturated;
        for (p = 0; p < NFFT; p++) {
            x[p].re = scaled(bin_re[p], e - 2);
            x[p].im = scaled(bin_im[p], e - 2);
        }
    } else {
        dft(x, NFFT);
    }

    chain.re_exp[sym][rx] = e;
    for (sc = 0; sc < NSC; sc++) {
        int k = bin_of(sc);

        if (is_fixed(STAGE_RAMP)) {
            int32_t re = bin_re[k], im = bin_im[k], crs_re = bin_re[k], crs_im = bin_im[k];
            int shift = mqr_model_rb_ramp_data(NSIZE, backoff, k, &re, &im);

            mqr_model_rb_ramp_crs(NSIZE, backoff, k, &crs_re, &crs_im);
            chain.re_fix[sym][rx][sc][0] = re;
            chain.re_fix[sym][rx][sc][1] = im;
            chain.re_shift[sym][rx][sc] = shift;
            chain.re[sym][rx][sc].re = scaled(re, e - 2 + shift);
            chain.re[sym][rx][sc].im = scaled(im, e - 2 + shift);
            chain.crs_fix[sym][rx][sc][0] = crs_re;
            chain.crs_fix[sym][rx][sc][1] = crs_im;
            chain.crs[sym][rx][sc].re = scaled(crs_re, e - 2);
            chain.crs[sym][rx][sc].im = scaled(crs_im, e - 2);
        } else {
            double angle = 2.0 * M_PI * (double)k * backoff / NFFT;

            chain.re[sym][rx][sc].re = x[k].re * cos(angle) - x[k].im * sin(angle);
            chain.re[sym][rx][sc].im = x[k].re * sin(angle) + x[k].im * cos(angle);
            chain.crs[sym][rx][sc] = chain.re[sym][rx][sc];
        }
    }
}

/* least-squares estimates of the crs of one symbol */
static void estimate(const plan_t *plan, int sf, int sym)
{
    int ports_code = plan->ports == 1 ? 0 : plan->ports == 2 ? 1 : 2;
    int rx, sc;

    for (rx = 0; rx < RX; rx++) {
        for (sc = 0; sc < NSC; sc++) {
            int port = mqr_model_crs_port(plan->cell_id, ports_code, 0, sf, sym, sc);
            int m = sc / 6;

            if (port < 0)
                continue;
            if (is_fixed(STAGE_CRS)) {
                int32_t hr, hi;

                mqr_model_crs_ls(plan->cell_id, 0, sf, sym, NRB, m, chain.crs_fix[sym][rx][sc][0],
                                 chain.crs_fix[sym][rx][sc][1], &hr, &hi);
                chain.h_fix[sym][rx][port][m][0] = hr;
                chain.h_fix[sym][rx][port][m][1] = hi;
                chain.h[sym][rx][port][m].re = scaled(hr, chain.re_exp[sym][rx] - 2);
                chain.h[sym][rx][port][m].im = scaled(hi, chain.re_exp[sym][rx] - 2);
            } else {
                uint32_t cinit = mqr_model_crs_cinit(plan->cell_id, 0, sf, sym);
                int mp = m + 110 - NRB;
                double a = 1 - 2 * mqr_model_crs_gold(cinit, 2 * mp);
                double b = 1 - 2 * mqr_model_crs_gold(cinit, 2 * mp + 1);
                cplx y = chain.crs[sym][rx][sc];

                chain.h[sym][rx][port][m].re = y.re * a + y.im * b;
                chain.h[sym][rx][port][m].im = y.im * a - y.re * b;
            }
        }
    }
}

typedef struct {
    mqr_eq_beat_t beat;
    cplx y[RX];
    cplx h[RX][MQR_MODEL_PORTS];
} re_t;

/* channel of one data re from its crs symbols */
static void channel(const plan_t *plan, int sym, int sc, re_t *out)
{
    int ports_code = plan->ports == 1 ? 0 : plan->ports == 2 ? 1 : 2;
    int scheme = plan->ports == 1 ? MQR_SCHEME_SINGLE : MQR_SCHEME_TXDIV;
    /* P_A 0 dB, and the P_B of each port count gives a ratio of one */
    double alpha = plan->ports == 4 ? sqrt(2.0) : 1.0;
    mqr_interp_in_t in;
    mqr_interp_out_t fix;
    int rx, p;

    memset(&in, 0, sizeof in);
    in.sc = sc;
    in.sym = sym;
    in.cell_id = plan->cell_id;
    in.bw = BW;
    in.ports_code = ports_code;
    in.scheme = scheme;
    in.pa = 4;
    in.pb = plan->ports == 1 ? 0 : 1;
    for (rx = 0; rx < RX; rx++) {
        out->y[rx] = chain.re[sym][rx][sc];
        out->beat.y_re[rx] = chain.re_fix[sym][rx][sc][0];
        out->beat.y_im[rx] = chain.re_fix[sym][rx][sc][1];
        out->beat.y_exp[rx] = chain.re_exp[sym][rx] - 2 + chain.re_shift[sym][rx][sc];
    }
    for (p = 0; p < plan->ports; p++) {
        mqr_interp_taps_t *taps = &in.taps[p];
        int t;

        mqr_model_interp_taps(p / 2, 0, SYMBOLS, 0, sym, MQR_INTERP_EXTRAPOLATE, taps);
        for (rx = 0; rx < RX; rx++) {
            out->h[rx][p].re = 0.0;
            out->h[rx][p].im = 0.0;
        }
        for (t = 0; t < taps->count; t++) {
            int source = taps->sym[t];
            int k0 = mqr_model_interp_k0(p, plan->cell_id, 0, source);
            /* exact time weight of the tap */
            double tau = taps->count == 1 ? 1.0 : (double)(sym - taps->sym[0]) / (taps->sym[1] - taps->sym[0]);
            double c = taps->count == 1 ? 1.0 : t ? tau : 1.0 - tau;
            int m, tt, d;

            mqr_model_interp_bracket(NRB, k0, sc, &m, &tt, &d);
            for (rx = 0; rx < RX; rx++) {
                cplx h0 = chain.h[source][rx][p][m], h1 = chain.h[source][rx][p][m + 1];
                double w = (double)tt / d;

                in.exp[rx][p][t] = chain.re_exp[source][rx] - 2;
                in.h0_re[rx][p][t] = chain.h_fix[source][rx][p][m][0];
                in.h0_im[rx][p][t] = chain.h_fix[source][rx][p][m][1];
                in.h1_re[rx][p][t] = chain.h_fix[source][rx][p][m + 1][0];
                in.h1_im[rx][p][t] = chain.h_fix[source][rx][p][m + 1][1];
                /* the estimates are root two times the channel */
                out->h[rx][p].re += c * alpha * ((1.0 - w) * h0.re + w * h1.re) / sqrt(2.0);
                out->h[rx][p].im += c * alpha * ((1.0 - w) * h0.im + w * h1.im) / sqrt(2.0);
            }
        }
    }
    if (is_fixed(STAGE_INTERP)) {
        mqr_model_interp(&in, RX, &fix);
        for (rx = 0; rx < RX; rx++) {
            out->beat.h_exp[rx] = fix.h_exp[rx];
            for (p = 0; p < MQR_MODEL_PORTS; p++) {
                out->beat.h_re[rx][p] = fix.h_re[rx][p];
                out->beat.h_im[rx][p] = fix.h_im[rx][p];
                out->h[rx][p].re = scaled(fix.h_re[rx][p], fix.h_exp[rx]);
                out->h[rx][p].im = scaled(fix.h_im[rx][p], fix.h_exp[rx]);
            }
        }
    }
    out->beat.noise = 0;
}

static cplx cmul_conj(cplx a, cplx b)
{
    cplx r = {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re};

    return r;
}

/* exact equalizer of one re, or of a pair when second is given */
static void equalize_exact(const re_t *r0, const re_t *r1, int port_a, int port_b, cplx *x0, cplx *x1)
{
    cplx n0 = {0, 0}, n1 = {0, 0};
    double d = 0;
    int rx;

    for (rx = 0; rx < RX; rx++) {
        cplx c1 = cmul_conj(r0->h[rx][port_a], r0->y[rx]);

        n0.re += c1.re;
        n0.im += c1.im;
        d += r0->h[rx][port_a].re * r0->h[rx][port_a].re + r0->h[rx][port_a].im * r0->h[rx][port_a].im;
        if (r1) {
            cplx hb0 = r0->h[rx][port_b], hb1 = r1->h[rx][port_b], ha1 = r1->h[rx][port_a];
            cplx c2_1 = cmul_conj(r1->y[rx], hb1);
            cplx c1_1 = cmul_conj(ha1, r1->y[rx]);
            cplx c2_0 = cmul_conj(r0->y[rx], hb0);

            /* c2 = hB conj(y) */
            n0.re += c2_1.re;
            n0.im += c2_1.im;
            n1.re += c1_1.re - c2_0.re;
            n1.im += c1_1.im - c2_0.im;
            d += hb0.re * hb0.re + hb0.im * hb0.im + ha1.re * ha1.re + ha1.im * ha1.im + hb1.re * hb1.re +
                 hb1.im * hb1.im;
        }
    }
    if (r1)
        d /= 2.0;
    x0->re = n0.re / d;
    x0->im = n0.im / d;
    if (r1) {
        x1->re = n1.re / d;
        x1->im = n1.im / d;
    }
}

static double level(int bits, int q, int offset)
{
    int c[4], j;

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

/* every data re of one subframe on the current chain; previous holds the chain before it */
static void run_subframe(mqr_tx *tx, int seq, const plan_t *plan, cplx *points, const cplx *previous,
                         result_t *result, double *subframe_worst)
{
    int sf = (plan->first_sf + seq) % 10;
    int groups = mqr_tx_record_groups(tx, seq);
    int ports_code = plan->ports == 1 ? 0 : plan->ports == 2 ? 1 : 2;
    double norm = sqrt(plan->mod == 0 ? 2.0 : plan->mod == 1 ? 10.0 : plan->mod == 2 ? 42.0 : 170.0);
    int sym, rx, index;

    for (sym = 0; sym < SYMBOLS; sym++)
        for (rx = 0; rx < RX; rx++)
            front(seq, sym, rx, plan->backoff);
    for (sym = 0; sym < SYMBOLS; sym++)
        if (mqr_model_crs_group(ports_code, 0, sym) >= 0)
            estimate(plan, sf, sym);

    for (index = 0; index < groups; index++) {
        const mqr_tx_group *group = mqr_tx_record_group(tx, seq, index);
        int pair = plan->ports > 1;
        re_t r0, r1;
        cplx x[2];
        int n, count = 1;

        channel(plan, group->sym, group->sc, &r0);
        if (pair) {
            const mqr_tx_group *second = mqr_tx_record_group(tx, seq, index + 1);
            int port_a = plan->ports == 2 ? 0 : ((index / 2) & 1);
            int port_b = plan->ports == 2 ? 1 : port_a + 2;

            channel(plan, second->sym, second->sc, &r1);
            count = 2;
            if (is_fixed(STAGE_EQ)) {
                int32_t f0[2], f1[2];
                uint32_t sinr;

                mqr_model_eq_pair(&r0.beat, &r1.beat, RX, port_a, port_b, f0, f1, &sinr);
                x[0].re = ldexp(f0[0], -MQR_MODEL_EQ_FRAC);
                x[0].im = ldexp(f0[1], -MQR_MODEL_EQ_FRAC);
                x[1].re = ldexp(f1[0], -MQR_MODEL_EQ_FRAC);
                x[1].im = ldexp(f1[1], -MQR_MODEL_EQ_FRAC);
            } else {
                equalize_exact(&r0, &r1, port_a, port_b, &x[0], &x[1]);
            }
        } else if (is_fixed(STAGE_EQ)) {
            int32_t f0[2];
            uint32_t sinr;

            mqr_model_eq_mrc(&r0.beat, RX, f0, &sinr);
            x[0].re = ldexp(f0[0], -MQR_MODEL_EQ_FRAC);
            x[0].im = ldexp(f0[1], -MQR_MODEL_EQ_FRAC);
        } else {
            equalize_exact(&r0, NULL, 0, 0, &x[0], NULL);
        }

        for (n = 0; n < count; n++) {
            const mqr_tx_group *g = mqr_tx_record_group(tx, seq, index + n);
            int q = plan->mod + 1;
            double ei = (x[n].re - level(g->bits[0], q, 0) / norm) * point_lsb;
            double eq = (x[n].im - level(g->bits[0], q, 1) / norm) * point_lsb;
            double worst = fabs(ei) > fabs(eq) ? fabs(ei) : fabs(eq);

            stat_add(&result->total, ei);
            stat_add(&result->total, eq);
            if (worst > *subframe_worst)
                *subframe_worst = worst;
            if (getenv("MQR_BUDGET_TRACE") && worst > atof(getenv("MQR_BUDGET_TRACE")))
                printf("trace chain %d sym %d sc %d: got (%.4f, %.4f) error (%.2f, %.2f) LSB\n", fixed_count, g->sym,
                       g->sc, x[n].re, x[n].im, ei, eq);
            if (previous) {
                stat_add(&result->stage, (x[n].re - previous[index + n].re) * point_lsb);
                stat_add(&result->stage, (x[n].im - previous[index + n].im) * point_lsb);
            }
            points[index + n] = x[n];
        }
        index += count - 1;
    }
}

#define MAX_PLANS 24

int main(int argc, char **argv)
{
    static const int port_counts[3] = {1, 2, 4};
    static const int backoffs[2][4] = {{0, 16, 72, 144}, {72, 144, 0, 16}};
    static const int cells[2] = {0, 503};
    double cfo_hz = argc > 1 ? atof(argv[1]) : 0.0;

    word_error = argc > 2 ? atoi(argv[2]) : 0;
    seed_base = argc > 3 ? atoi(argv[3]) : 1000;
    plan_t plans[MAX_PLANS];
    int num_plans = 0;
    result_t result[STAGES + 1], unclipped[STAGES + 1], subframe[STAGES + 1];
    double worst[STAGES + 1][MAX_PLANS];
    int saturated[MAX_PLANS];
    int e, t, c, p, m, v;

    point_lsb = ldexp(1.0, MQR_MODEL_EQ_FRAC);
    freq_word = (uint32_t)(int32_t)floor(cfo_hz * 4294967296.0 / 30.72e6 + 0.5);
    memset(result, 0, sizeof result);
    memset(unclipped, 0, sizeof unclipped);
    memset(worst, 0, sizeof worst);

    /* the subframes of the two flat-channel tests */
    for (c = 0; c < 2; c++)
        for (p = 0; p < 3; p++)
            for (m = 0; m < 4; m++) {
                plans[num_plans].cell_id = cells[c];
                plans[num_plans].ports = port_counts[p];
                plans[num_plans].mod = m;
                plans[num_plans].backoff = backoffs[c][(p + m) % 4];
                plans[num_plans].first_sf = (9 + num_plans) % 10;
                num_plans++;
            }

    for (t = 0; t < num_plans; t++) {
        const plan_t *plan = &plans[t];
        mqr_tx_channel channel_cfg = {0.0, 0.0, 0.0, MQR_TX_NO_NOISE, 12.0, MQR_TX_CHANNEL_FLAT};
        mqr_tx_subframe sub;
        mqr_tx *tx = mqr_tx_new(seed_base + t, BW, 0, plan->cell_id, RX, plan->first_sf);
        static cplx points[STAGES + 1][NSC * SYMBOLS];
        uint32_t samples[MQR_TX_MAX_RX];
        int64_t n;

        channel_cfg.cfo_hz = (double)(int32_t)freq_word * 30.72e6 / 4294967296.0;
        mqr_tx_set_channel(tx, &channel_cfg);
        memset(&sub, 0, sizeof sub);
        sub.ports = plan->ports;
        sub.cfi = 2;
        sub.scheme = plan->ports == 1 ? MQR_TX_SCHEME_SINGLE : MQR_TX_SCHEME_TXDIV;
        sub.layers = 1;
        sub.mod[0] = plan->mod;
        sub.pa = 4;
        sub.pb = plan->ports == 1 ? 0 : 1;
        sub.rb[0] = sub.rb[1] = sub.rb[2] = 0xffffffffu;
        sub.rb[3] = 0xfu;
        /* one subframe ahead, so the data subframe is seq 1 */
        mqr_tx_push(tx, &sub);
        if (mqr_tx_push(tx, &sub) != 1) {
            fprintf(stderr, "transmitter refused a subframe: %s\n", mqr_tx_error(tx));
            return 1;
        }
        for (n = 0; n < 2 * SAMPLES; n++) {
            mqr_tx_step(tx, samples);
            if (n < SAMPLES)
                continue;
            for (c = 0; c < RX; c++) {
                in_fix[c][n - SAMPLES][0] = (int16_t)(samples[c] & 0xffff);
                in_fix[c][n - SAMPLES][1] = (int16_t)(samples[c] >> 16);
                mqr_tx_exact(tx, c, &in_exact[c][n - SAMPLES][0], &in_exact[c][n - SAMPLES][1]);
            }
        }

        memset(subframe, 0, sizeof subframe);
        for (v = 0; v <= STAGES; v++) {
            fixed_count = v;
            saturated_symbols = 0;
            run_subframe(tx, 1, plan, points[v], v ? points[v - 1] : NULL, &subframe[v], &worst[v][t]);
            saturated[t] = saturated_symbols;
        }
        for (v = 0; v <= STAGES; v++) {
            merge(&result[v], &subframe[v]);
            if (saturated[t] == 0)
                merge(&unclipped[v], &subframe[v]);
        }
        mqr_tx_free(tx);
    }

    printf("equalized-point error of a noiseless flat channel, LSB of 2^-%d\n", MQR_MODEL_EQ_FRAC);
    printf("20 MHz, normal CP, %d receive antennas, cells 0 and 503, 1, 2 and 4 ports, QPSK to 256QAM,\n", RX);
    printf("backoffs 0, 16, 72 and 144, frequency offset %.1f Hz (word %d), receiver's word %d\n",
           (double)(int32_t)freq_word * 30.72e6 / 4294967296.0, (int32_t)freq_word,
           (int32_t)(freq_word + (uint32_t)word_error));
    printf("each row runs one more stage in fixed point, from the input on;\n");
    printf("'added' compares each RE with the row above, 'total' with the transmitted point\n\n");
    print_table("every subframe", result);
    e = 0;
    for (t = 0; t < num_plans; t++)
        e += saturated[t] == 0;
    printf("\n");
    print_table(e == num_plans ? "every subframe, none has a clipped FFT symbol" :
                                 "only the subframes without a clipped FFT symbol", unclipped);
    printf("\nworst RE per subframe, every stage fixed\n");
    for (t = 0; t < num_plans; t++)
        printf("cell %3d, %d port%s, mod %d, backoff %3d: %6.3f LSB, %2d of %d FFT symbols saturated\n",
               plans[t].cell_id, plans[t].ports, plans[t].ports == 1 ? " " : "s", plans[t].mod, plans[t].backoff,
               worst[STAGES][t], saturated[t], SYMBOLS * RX);
    e = 0;
    for (t = 0; t < num_plans; t++)
        if (worst[STAGES][t] > 1.0)
            e++;
    printf("%d of %d subframes over 1 LSB\n", e, num_plans);

    /* the exact chain must give the transmitted points back, or the table measures the driver */
    if (result[0].total.worst > 1e-3 || result[STAGES].total.count == 0) {
        printf("exact chain off by %.2e LSB: the driver is wrong\n", result[0].total.worst);
        return 1;
    }
    return 0;
}
