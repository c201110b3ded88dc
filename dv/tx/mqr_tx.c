#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_tx.h"

#define MAX_TAPS 8
#define SINUSOIDS 12
#define FADE_UPDATE 32
#define HISTORY 256
#define RESAMPLE_TAPS 16
#define RESAMPLE_PHASES 256
#define FULL_SCALE 32767.0
#define EQUAL_PATHS 5

/* four-port transmit diversity sends twice the power of two ports on each RE */
#define NOMINAL_RE_POWER 4.0

typedef struct {
    double re, im;
} cplx;

typedef struct {
    int seq;
    int sf;
    mqr_tx_subframe config;
    int sparse_control;
    int pdsch_symbols;
    double amplitude;
    cplx *grid;                 /* [port][sym][sc] */
    mqr_tx_group *groups;
    int num_groups;
    int symbol_groups[MQR_TX_MAX_SYM];
    int generated;
    int released;
} subframe_record;

typedef struct {
    double doppler_cos[SINUSOIDS];
    double phase[SINUSOIDS];
    double amplitude;
    int delay;
} fading_tap;

struct mqr_tx {
    uint64_t rng_bits;
    uint64_t rng_channel;
    uint64_t rng_noise;
    int bw, cp_ext, cell_id, num_rx, first_sf, tdd;
    int nrb, nsc, fft_size, nsym, samples_per_subframe;
    mqr_tx_channel channel;
    int num_taps;
    fading_tap taps[MQR_TX_MAX_RX][MQR_TX_MAX_PORTS][MAX_TAPS];
    cplx gain[MQR_TX_MAX_RX][MQR_TX_MAX_PORTS][MAX_TAPS];
    double scale;
    int last_ports;
    int sparse_control;
    int pdsch_symbols;
    double level_db;
    int64_t clipped;

    subframe_record *records;
    int num_records, cap_records;

    /* transmit time signal of the subframe being sent */
    cplx *tx_time[MQR_TX_MAX_PORTS];
    int tx_seq;
    int64_t tx_base;

    /* history of transmit samples per port for the multipath taps */
    cplx tx_hist[MQR_TX_MAX_PORTS][HISTORY];
    int64_t tx_next;

    /* channel output before resampling */
    cplx ch_hist[MQR_TX_MAX_RX][HISTORY];
    int64_t ch_next;

    double resample_table[RESAMPLE_PHASES][RESAMPLE_TAPS];
    int64_t out_next;
    double exact_re[MQR_TX_MAX_RX], exact_im[MQR_TX_MAX_RX];
    int64_t out_count;
    double out_energy;
    int out_peak;
    char error[160];
};

static uint64_t next_random(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static double uniform(uint64_t *state)
{
    return (double)(next_random(state) >> 11) * (1.0 / 9007199254740992.0);
}

static double gaussian(uint64_t *state)
{
    double u1 = uniform(state);
    double u2 = uniform(state);
    if (u1 < 1e-300)
        u1 = 1e-300;
    return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

const char *mqr_tx_error(const mqr_tx *tx)
{
    return tx->error;
}

/* channel profile, delays in Ts and powers in dB, inside the normal CP */
static const int profile_delay[7] = {0, 2, 6, 12, 24, 48, 80};
static const double profile_power_db[7] = {0.0, -1.0, -2.0, -3.0, -8.0, -17.2, -20.8};

static int fading(const mqr_tx *tx)
{
    return tx->channel.profile == MQR_TX_CHANNEL_MULTIPATH || tx->channel.profile == MQR_TX_CHANNEL_FLAT_FADING;
}

static void build_channel(mqr_tx *tx)
{
    int r, p, t, m;
    double total = 0.0;

    tx->num_taps = tx->channel.profile == MQR_TX_CHANNEL_MULTIPATH ? 7 : 1;
    if (tx->channel.profile == MQR_TX_CHANNEL_EQUAL_PATHS)
        tx->num_taps = EQUAL_PATHS;
    for (t = 0; t < tx->num_taps; t++)
        total += pow(10.0, profile_power_db[t] / 10.0);

    for (r = 0; r < MQR_TX_MAX_RX; r++)
        for (p = 0; p < MQR_TX_MAX_PORTS; p++)
            for (t = 0; t < tx->num_taps; t++) {
                fading_tap *tap = &tx->taps[r][p][t];
                if (fading(tx)) {
                    tap->delay = profile_delay[t];
                    tap->amplitude = sqrt(pow(10.0, profile_power_db[t] / 10.0) / total / SINUSOIDS);
                    for (m = 0; m < SINUSOIDS; m++) {
                        double alpha = 2.0 * M_PI * uniform(&tx->rng_channel);
                        tap->doppler_cos[m] = cos(alpha);
                        tap->phase[m] = 2.0 * M_PI * uniform(&tx->rng_channel);
                    }
                } else if (tx->channel.profile == MQR_TX_CHANNEL_EQUAL_PATHS) {
                    /* the taps line up on one subcarrier of each antenna pair, a peak 7 dB over the mean */
                    int peak_sc = 97 + 211 * r + 149 * p;
                    tap->delay = t;
                    tap->amplitude = sqrt(1.0 / EQUAL_PATHS);
                    tap->phase[0] = 2.0 * M_PI * (0.37 * p + 0.13 * r + (double)(t * peak_sc) / tx->fft_size);
                    tap->doppler_cos[0] = 0.0;
                } else {
                    /* fixed unit-magnitude gain per antenna pair */
                    double row = tx->channel.profile == MQR_TX_CHANNEL_RANK_ONE ? 0.0 : 0.13 * r;
                    double dft = 0.0;
                    if (tx->channel.profile == MQR_TX_CHANNEL_UNITARY)
                        dft = -(double)(r * p % tx->num_rx) / tx->num_rx;
                    tap->delay = 0;
                    tap->amplitude = 1.0;
                    tap->phase[0] = 2.0 * M_PI * (row + 0.37 * p + 0.05 + dft);
                    tap->doppler_cos[0] = 0.0;
                }
            }
}

/* gain of one tap at channel sample n */
static cplx tap_gain(const mqr_tx *tx, const fading_tap *tap, int64_t n)
{
    double time = (double)n / 30.72e6 * (2048.0 / tx->fft_size);
    cplx g = {0.0, 0.0};
    int m;

    if (fading(tx)) {
        for (m = 0; m < SINUSOIDS; m++) {
            double phase = 2.0 * M_PI * tx->channel.doppler_hz * tap->doppler_cos[m] * time + tap->phase[m];
            g.re += tap->amplitude * cos(phase);
            g.im += tap->amplitude * sin(phase);
        }
    } else if (tx->channel.profile == MQR_TX_CHANNEL_EQUAL_PATHS) {
        g.re = tap->amplitude * cos(tap->phase[0]);
        g.im = tap->amplitude * sin(tap->phase[0]);
    } else {
        g.re = cos(tap->phase[0]);
        g.im = sin(tap->phase[0]);
    }
    return g;
}

static void update_gains(mqr_tx *tx, int64_t n)
{
    int r, p, t;

    for (r = 0; r < tx->num_rx; r++)
        for (p = 0; p < MQR_TX_MAX_PORTS; p++)
            for (t = 0; t < tx->num_taps; t++)
                tx->gain[r][p][t] = tap_gain(tx, &tx->taps[r][p][t], n);
}

static void build_resampler(mqr_tx *tx)
{
    int phase, k;

    for (phase = 0; phase < RESAMPLE_PHASES; phase++) {
        double frac = (double)phase / RESAMPLE_PHASES;
        double sum = 0.0;
        for (k = 0; k < RESAMPLE_TAPS; k++) {
            double x = (double)(k - RESAMPLE_TAPS / 2 + 1) - frac;
            double sinc = fabs(x) < 1e-12 ? 1.0 : sin(M_PI * x) / (M_PI * x);
            double window = 0.5 + 0.5 * cos(M_PI * x / (RESAMPLE_TAPS / 2));
            tx->resample_table[phase][k] = sinc * window;
            sum += sinc * window;
        }
        for (k = 0; k < RESAMPLE_TAPS; k++)
            tx->resample_table[phase][k] /= sum;
    }
}

void mqr_tx_set_tdd(mqr_tx *tx, int tdd)
{
    tx->tdd = tdd != 0;
}

void mqr_tx_set_control(mqr_tx *tx, int sparse)
{
    tx->sparse_control = sparse != 0;
}

void mqr_tx_set_pdsch_symbols(mqr_tx *tx, int symbols)
{
    tx->pdsch_symbols = symbols;
}

void mqr_tx_set_level(mqr_tx *tx, double level_db)
{
    tx->level_db = level_db;
}

mqr_tx *mqr_tx_new(uint64_t seed, int bw, int cp_ext, int cell_id, int num_rx, int first_sf)
{
    mqr_tx *tx;
    int p;

    if (bw < 0 || bw > 5 || cell_id < 0 || cell_id > 503 || num_rx < 1 || num_rx > MQR_TX_MAX_RX)
        return NULL;
    tx = (mqr_tx *)calloc(1, sizeof(*tx));
    tx->rng_bits = seed * 0x100000001B3ull + 1;
    tx->rng_channel = seed * 0x100000001B3ull + 2;
    tx->rng_noise = seed * 0x100000001B3ull + 3;
    tx->bw = bw;
    tx->cp_ext = cp_ext;
    tx->cell_id = cell_id;
    tx->num_rx = num_rx;
    tx->first_sf = first_sf % 10;
    tx->nrb = mqr_tx_nrb(bw);
    tx->nsc = 12 * tx->nrb;
    tx->fft_size = mqr_tx_fft_size(bw);
    tx->nsym = 2 * mqr_tx_symbols_per_slot(cp_ext);
    tx->samples_per_subframe = 15 * tx->fft_size;
    tx->last_ports = 1;
    tx->tx_seq = -1;
    for (p = 0; p < MQR_TX_MAX_PORTS; p++)
        tx->tx_time[p] = (cplx *)calloc((size_t)tx->samples_per_subframe, sizeof(cplx));
    tx->channel.profile = MQR_TX_CHANNEL_FLAT;
    tx->channel.snr_db = MQR_TX_NO_NOISE;
    tx->channel.backoff_db = 12.0;
    build_channel(tx);
    update_gains(tx, 0);
    build_resampler(tx);
    tx->scale = FULL_SCALE * pow(10.0, -tx->channel.backoff_db / 20.0) / sqrt(NOMINAL_RE_POWER * tx->nsc / tx->fft_size);
    return tx;
}

void mqr_tx_free(mqr_tx *tx)
{
    int i, p;

    if (!tx)
        return;
    for (i = 0; i < tx->num_records; i++) {
        free(tx->records[i].grid);
        free(tx->records[i].groups);
    }
    free(tx->records);
    for (p = 0; p < MQR_TX_MAX_PORTS; p++)
        free(tx->tx_time[p]);
    free(tx);
}

void mqr_tx_set_channel(mqr_tx *tx, const mqr_tx_channel *channel)
{
    tx->channel = *channel;
    build_channel(tx);
    update_gains(tx, tx->ch_next);
    tx->scale = FULL_SCALE * pow(10.0, -tx->channel.backoff_db / 20.0) / sqrt(NOMINAL_RE_POWER * tx->nsc / tx->fft_size);
}

int mqr_tx_samples_per_subframe(const mqr_tx *tx)
{
    return tx->samples_per_subframe;
}

double mqr_tx_scale(const mqr_tx *tx)
{
    return tx->scale;
}

void mqr_tx_exact(const mqr_tx *tx, int rx, double *re, double *im)
{
    *re = tx->exact_re[rx];
    *im = tx->exact_im[rx];
}

int64_t mqr_tx_position(const mqr_tx *tx)
{
    return tx->out_next;
}

/* resource grid */

static cplx *grid_at(const mqr_tx *tx, cplx *grid, int port, int sym, int sc)
{
    return &grid[((size_t)port * tx->nsym + sym) * tx->nsc + sc];
}

static int in_centre(const mqr_tx *tx, int sc)
{
    return sc >= 6 * tx->nrb - 36 && sc < 6 * tx->nrb + 36;
}

/* 1 for a PSS or SSS symbol of this subframe, 2 for a PBCH symbol */
static int broadcast_symbol(const mqr_tx *tx, int sf, int sym)
{
    int nslot = mqr_tx_symbols_per_slot(tx->cp_ext);

    if (tx->tdd) {
        if ((sf == 0 || sf == 5) && sym == 2 * nslot - 1)
            return 1;
        if ((sf == 1 || sf == 6) && sym == 2)
            return 1;
    } else if ((sf == 0 || sf == 5) && (sym == nslot - 1 || sym == nslot - 2)) {
        return 1;
    }
    if (sf == 0 && sym >= nslot && sym < nslot + 4)
        return 2;
    return 0;
}

static int pdsch_re(const mqr_tx *tx, const mqr_tx_subframe *config, int sym, int sc)
{
    int rb = sc / 12;

    if (sym < config->cfi)
        return 0;
    if (!((config->rb[rb / 32] >> (rb % 32)) & 1u))
        return 0;
    if (mqr_tx_crs_port(tx->cell_id, config->ports, tx->cp_ext, sym, sc) >= 0)
        return 0;
    if (broadcast_symbol(tx, config->sf, sym) && in_centre(tx, sc))
        return 0;
    return 1;
}

/* the four REGs of the PCFICH in symbol 0, 3GPP TS 36.211, sections 6.2.4 and 6.7.4. A REG of symbol 0
   skips the CRS places of ports 0 and 1 whatever the port count. */
static int pcfich_re(const mqr_tx *tx, int sc)
{
    int k_bar = 6 * (tx->cell_id % (2 * tx->nrb));
    int i;

    if (sc % 3 == tx->cell_id % 6 % 3)
        return 0;
    for (i = 0; i < 4; i++) {
        int first = (k_bar + (i * tx->nrb / 2) * 6) % tx->nsc;
        if (sc >= first && sc < first + 6)
            return 1;
    }
    return 0;
}

static void random_qpsk(mqr_tx *tx, cplx *value)
{
    unsigned bits = (unsigned)(next_random(&tx->rng_bits) & 3u);
    mqr_tx_modulate(0, bits, &value->re, &value->im);
}

/* PDSCH-to-CRS amplitude, 3GPP TS 36.213, section 5.2 */
static double pdsch_amplitude(const mqr_tx *tx, const mqr_tx_subframe *config, int sym)
{
    static const double pa_db[8] = {-6.0, -4.77, -3.0, -1.77, 0.0, 1.0, 2.0, 3.0};
    static const double ratio_one[4] = {1.0, 4.0 / 5.0, 3.0 / 5.0, 2.0 / 5.0};
    static const double ratio_multi[4] = {5.0 / 4.0, 1.0, 3.0 / 4.0, 1.0 / 2.0};
    int nslot = mqr_tx_symbols_per_slot(tx->cp_ext);
    int l = sym % nslot;
    double rho_a_db = pa_db[config->pa & 7];
    double rho;
    int crs_symbol;

    if (config->ports == 4 && config->scheme == MQR_TX_SCHEME_TXDIV)
        rho_a_db += 10.0 * log10(2.0);
    rho = pow(10.0, rho_a_db / 10.0);
    crs_symbol = (l == 0 || l == nslot - 3 || (config->ports == 4 && l == 1));
    if (crs_symbol)
        rho *= (config->ports == 1 ? ratio_one : ratio_multi)[config->pb & 3];
    return sqrt(rho);
}

static int check_config(mqr_tx *tx, const mqr_tx_subframe *c)
{
    double w_re[4][4], w_im[4][4];

    if (c->ports != 1 && c->ports != 2 && c->ports != 4)
        return snprintf(tx->error, sizeof(tx->error), "ports %d", c->ports), -1;
    if (c->cfi < 1 || c->cfi > 4)
        return snprintf(tx->error, sizeof(tx->error), "cfi %d", c->cfi), -1;
    if (c->layers < 1 || c->layers > MQR_TX_MAX_LAYERS)
        return snprintf(tx->error, sizeof(tx->error), "layers %d", c->layers), -1;
    if (c->scheme == MQR_TX_SCHEME_TXDIV) {
        if (c->ports == 1 || c->layers != 1)
            return snprintf(tx->error, sizeof(tx->error), "transmit diversity with %d ports", c->ports), -1;
        return 0;
    }
    if (mqr_tx_precoder(c->ports, c->scheme, c->layers, c->pmi, 0, w_re, w_im))
        return snprintf(tx->error, sizeof(tx->error), "scheme %d with %d ports, %d layers and PMI %d", c->scheme,
                        c->ports, c->layers, c->pmi), -1;
    return 0;
}

/* the symbols of one RE: codeword symbols in order, then mapped to layers */
static void draw_layers(mqr_tx *tx, const mqr_tx_subframe *config, mqr_tx_group *group, cplx *x)
{
    unsigned bits[2][2];
    int q, slot, layer;

    for (q = 0; q < mqr_tx_codewords(config->layers); q++)
        for (slot = 0; slot < mqr_tx_codeword_layers(config->layers, q); slot++) {
            int nbits = mqr_tx_bits_per_symbol(config->mod[q]);
            bits[q][slot] = (unsigned)(next_random(&tx->rng_bits) & ((1u << nbits) - 1u));
        }
    group->layers = (uint8_t)config->layers;
    for (layer = 0; layer < config->layers; layer++) {
        q = mqr_tx_layer_codeword(config->layers, layer, &slot);
        group->nbits[layer] = (uint8_t)mqr_tx_bits_per_symbol(config->mod[q]);
        group->bits[layer] = (uint8_t)bits[q][slot];
        mqr_tx_modulate(config->mod[q], bits[q][slot], &x[layer].re, &x[layer].im);
    }
}

int mqr_tx_push(mqr_tx *tx, const mqr_tx_subframe *config)
{
    subframe_record *rec;
    cplx *grid;
    uint8_t *crs_bits;
    int nslot = mqr_tx_symbols_per_slot(tx->cp_ext);
    int sym, sc, p, k, n;
    double pss_re[62], pss_im[62], sss[62];

    if (check_config(tx, config))
        return -1;
    for (k = 0; k < 4; k++)
        for (n = 0; n < 32; n++)
            if (((config->rb[k] >> n) & 1u) && 32 * k + n >= tx->nrb)
                return snprintf(tx->error, sizeof(tx->error), "RB %d beyond the band", 32 * k + n), -1;

    if (tx->num_records == tx->cap_records) {
        tx->cap_records = tx->cap_records ? 2 * tx->cap_records : 16;
        tx->records = (subframe_record *)realloc(tx->records, (size_t)tx->cap_records * sizeof(*tx->records));
    }
    rec = &tx->records[tx->num_records];
    memset(rec, 0, sizeof(*rec));
    rec->seq = tx->num_records;
    rec->sf = (tx->first_sf + rec->seq) % 10;
    rec->config = *config;
    rec->config.sf = rec->sf;
    rec->sparse_control = tx->sparse_control;
    rec->pdsch_symbols = tx->pdsch_symbols > 0 && tx->pdsch_symbols < tx->nsym ? tx->pdsch_symbols : tx->nsym;
    rec->amplitude = pow(10.0, tx->level_db / 20.0);
    config = &rec->config;
    grid = (cplx *)calloc((size_t)MQR_TX_MAX_PORTS * tx->nsym * tx->nsc, sizeof(cplx));
    rec->grid = grid;
    rec->groups = (mqr_tx_group *)calloc((size_t)tx->nsym * tx->nsc, sizeof(mqr_tx_group));
    tx->num_records++;

    /* cell-specific reference signals */
    crs_bits = (uint8_t *)malloc(4 * MQR_TX_NRB_MAX);
    for (sym = 0; sym < tx->nsym; sym++) {
        int ns = 2 * rec->sf + sym / nslot;
        int l = sym % nslot;
        uint32_t c_init = (uint32_t)((1u << 10) * (7u * (ns + 1) + l + 1) * (2u * tx->cell_id + 1) +
                                     2u * tx->cell_id + (tx->cp_ext ? 0u : 1u));
        int have = 0;
        for (sc = 0; sc < tx->nsc; sc++)
            if (mqr_tx_crs_port(tx->cell_id, config->ports, tx->cp_ext, sym, sc) >= 0)
                have = 1;
        if (!have)
            continue;
        mqr_tx_gold(c_init, 4 * MQR_TX_NRB_MAX, crs_bits);
        for (sc = 0; sc < tx->nsc; sc++) {
            int port = mqr_tx_crs_port(tx->cell_id, config->ports, tx->cp_ext, sym, sc);
            int m = sc / 6 + MQR_TX_NRB_MAX - tx->nrb;
            cplx *value;
            if (port < 0)
                continue;
            value = grid_at(tx, grid, port, sym, sc);
            value->re = (1 - 2 * crs_bits[2 * m]) / sqrt(2.0);
            value->im = (1 - 2 * crs_bits[2 * m + 1]) / sqrt(2.0);
        }
    }
    free(crs_bits);

    /* synchronization signals and PBCH on port 0. FDD sends the SSS and PSS in the last two symbols of slots 0
       and 10; TDD sends the SSS in the last symbol of subframes 0 and 5, and the PSS in the third symbol of
       subframes 1 and 6 (3GPP TS 36.211, sections 6.11.1.2 and 6.11.2.2) */
    if (rec->sf == 0 || rec->sf == 5) {
        int base = 6 * tx->nrb - 31;
        int sss_sym = tx->tdd ? 2 * nslot - 1 : nslot - 2;
        mqr_tx_pss(tx->cell_id % 3, pss_re, pss_im);
        mqr_tx_sss(tx->cell_id / 3, tx->cell_id % 3, rec->sf == 5, sss);
        for (n = 0; n < 62; n++) {
            cplx *sss_value = grid_at(tx, grid, 0, sss_sym, base + n);
            sss_value->re = sss[n];
            sss_value->im = 0.0;
            if (!tx->tdd) {
                cplx *pss = grid_at(tx, grid, 0, nslot - 1, base + n);
                pss->re = pss_re[n];
                pss->im = pss_im[n];
            }
        }
    }
    if (tx->tdd && (rec->sf == 1 || rec->sf == 6)) {
        int base = 6 * tx->nrb - 31;
        mqr_tx_pss(tx->cell_id % 3, pss_re, pss_im);
        for (n = 0; n < 62; n++) {
            cplx *pss = grid_at(tx, grid, 0, 2, base + n);
            pss->re = pss_re[n];
            pss->im = pss_im[n];
        }
    }
    if (rec->sf == 0)
        for (sym = nslot; sym < nslot + 4; sym++)
            for (sc = 6 * tx->nrb - 36; sc < 6 * tx->nrb + 36; sc++)
                if (mqr_tx_crs_port(tx->cell_id, 4, tx->cp_ext, sym, sc) < 0)
                    random_qpsk(tx, grid_at(tx, grid, 0, sym, sc));

    /* control region, random QPSK on port 0 */
    for (sym = 0; sym < config->cfi; sym++)
        for (sc = 0; sc < tx->nsc; sc++) {
            if (mqr_tx_crs_port(tx->cell_id, config->ports, tx->cp_ext, sym, sc) >= 0)
                continue;
            if (rec->sparse_control && (sym != 0 || !pcfich_re(tx, sc)))
                continue;
            random_qpsk(tx, grid_at(tx, grid, 0, sym, sc));
        }

    /* PDSCH */
    for (sym = config->cfi; sym < rec->pdsch_symbols; sym++) {
        int list[MQR_TX_NRB_MAX * 12];
        int count = 0;
        int block = config->scheme == MQR_TX_SCHEME_TXDIV ? config->ports : 1;
        double amplitude = pdsch_amplitude(tx, config, sym);

        for (sc = 0; sc < tx->nsc; sc++)
            if (pdsch_re(tx, config, sym, sc))
                list[count++] = sc;
        if (count % block) {
            snprintf(tx->error, sizeof(tx->error), "symbol %d holds %d REs, not a multiple of %d", sym, count, block);
            tx->num_records--;
            free(rec->grid);
            free(rec->groups);
            return -1;
        }

        for (n = 0; n < count; n += block) {
            cplx d[MQR_TX_MAX_PORTS];
            cplx x[MQR_TX_MAX_LAYERS];
            int j;

            for (j = 0; j < block; j++) {
                mqr_tx_group *group = &rec->groups[rec->num_groups + j];
                group->sym = (uint8_t)sym;
                group->sc = (uint16_t)list[n + j];
                draw_layers(tx, config, group, block > 1 ? &d[j] : x);
            }

            if (config->scheme != MQR_TX_SCHEME_TXDIV) {
                /*
                 * 3GPP TS 36.211, section 6.3.4.2. Every row of the precoder
                 * has power 1/ports, and each port sends its PDSCH at rho
                 * times its own CRS EPRE in every scheme (3GPP TS 36.213,
                 * section 5.2), so the layers are scaled by sqrt(ports).
                 */
                double w_re[4][4], w_im[4][4];
                double gain = amplitude * sqrt((double)config->ports);
                mqr_tx_precoder(config->ports, config->scheme, config->layers, config->pmi, rec->num_groups, w_re,
                                w_im);
                for (p = 0; p < config->ports; p++) {
                    cplx *value = grid_at(tx, grid, p, sym, list[n]);
                    int layer;
                    value->re = value->im = 0.0;
                    for (layer = 0; layer < config->layers; layer++) {
                        value->re += gain * (w_re[p][layer] * x[layer].re - w_im[p][layer] * x[layer].im);
                        value->im += gain * (w_re[p][layer] * x[layer].im + w_im[p][layer] * x[layer].re);
                    }
                }
            } else {
                /*
                 * 3GPP TS 36.211, section 6.3.4.3. The scaling of section 6.3.5
                 * sets each port's PDSCH EPRE to rho times the CRS EPRE, so the
                 * 1/sqrt(2) of the precoder is taken back here.
                 */
                const double h = amplitude;
                int pair, first_port, second_port;
                for (pair = 0; pair < block / 2; pair++) {
                    cplx a = d[2 * pair];
                    cplx b = d[2 * pair + 1];
                    int re0 = list[n + 2 * pair];
                    int re1 = list[n + 2 * pair + 1];
                    cplx *value;
                    first_port = block == 2 ? 0 : pair;
                    second_port = block == 2 ? 1 : pair + 2;
                    value = grid_at(tx, grid, first_port, sym, re0);
                    value->re = h * a.re;
                    value->im = h * a.im;
                    value = grid_at(tx, grid, second_port, sym, re0);
                    value->re = -h * b.re;
                    value->im = h * b.im;
                    value = grid_at(tx, grid, first_port, sym, re1);
                    value->re = h * b.re;
                    value->im = h * b.im;
                    value = grid_at(tx, grid, second_port, sym, re1);
                    value->re = h * a.re;
                    value->im = -h * a.im;
                }
            }
            rec->num_groups += block;
            rec->symbol_groups[sym] += block;
        }
    }
    return rec->seq;
}

int mqr_tx_record_groups(const mqr_tx *tx, int seq)
{
    if (seq < 0 || seq >= tx->num_records)
        return -1;
    return tx->records[seq].num_groups;
}

const mqr_tx_group *mqr_tx_record_group(const mqr_tx *tx, int seq, int index)
{
    if (seq < 0 || seq >= tx->num_records || tx->records[seq].released)
        return NULL;
    if (index < 0 || index >= tx->records[seq].num_groups)
        return NULL;
    return &tx->records[seq].groups[index];
}

int mqr_tx_record_symbol_groups(const mqr_tx *tx, int seq, int sym)
{
    if (seq < 0 || seq >= tx->num_records || sym < 0 || sym >= MQR_TX_MAX_SYM)
        return -1;
    return tx->records[seq].symbol_groups[sym];
}

int mqr_tx_record_sf(const mqr_tx *tx, int seq)
{
    if (seq < 0 || seq >= tx->num_records)
        return -1;
    return tx->records[seq].sf;
}

void mqr_tx_record_release(mqr_tx *tx, int seq)
{
    if (seq < 0 || seq >= tx->num_records)
        return;
    free(tx->records[seq].groups);
    tx->records[seq].groups = NULL;
    tx->records[seq].released = 1;
}

/*
 * channel of one port at one receive antenna over the useful part of a symbol, as a receiver
 * sees it whose window and subcarriers keep the nominal timing of the stream: the tap gains
 * averaged over the window as the channel applied them (one value per FADE_UPDATE samples),
 * the tap delays, and the delay the drift has added at the window centre. The carrier offset
 * is left out, as tracking removes it.
 */
void mqr_tx_true_channel(const mqr_tx *tx, int seq, int sym, int rx, int port, double *re, double *im)
{
    int nslot = mqr_tx_symbols_per_slot(tx->cp_ext);
    int64_t start = (int64_t)seq * tx->samples_per_subframe;
    double stretch = 1.0 + tx->channel.drift_ppm * 1e-6;
    double drift;
    cplx mean[MAX_TAPS];
    int i, t, sc;

    for (i = 0; i < sym; i++)
        start += mqr_tx_cp_length(tx->fft_size, tx->cp_ext, i % nslot) + tx->fft_size;
    start += mqr_tx_cp_length(tx->fft_size, tx->cp_ext, sym % nslot);
    drift = (stretch - 1.0) * ((double)start + tx->fft_size / 2.0);

    for (t = 0; t < tx->num_taps; t++) {
        mean[t].re = 0.0;
        mean[t].im = 0.0;
        for (i = 0; i < tx->fft_size; i++) {
            int64_t n = (int64_t)floor((double)(start + i) * stretch);
            cplx g = tap_gain(tx, &tx->taps[rx][port][t], fading(tx) ? n - n % FADE_UPDATE : n);

            mean[t].re += g.re / tx->fft_size;
            mean[t].im += g.im / tx->fft_size;
        }
    }
    for (sc = 0; sc < tx->nsc; sc++) {
        int k = sc < 6 * tx->nrb ? sc - 6 * tx->nrb : sc - 6 * tx->nrb + 1;
        cplx h = {0.0, 0.0};

        for (t = 0; t < tx->num_taps; t++) {
            double angle = 2.0 * M_PI * k * (drift - tx->taps[rx][port][t].delay) / tx->fft_size;

            h.re += mean[t].re * cos(angle) - mean[t].im * sin(angle);
            h.im += mean[t].re * sin(angle) + mean[t].im * cos(angle);
        }
        re[sc] = h.re;
        im[sc] = h.im;
    }
}

/* time signal */

static void idle_subframe(mqr_tx *tx)
{
    mqr_tx_subframe config;

    memset(&config, 0, sizeof(config));
    config.ports = tx->last_ports;
    config.cfi = 2;
    config.layers = 1;
    config.scheme = config.ports == 1 ? MQR_TX_SCHEME_SINGLE : MQR_TX_SCHEME_TXDIV;
    config.pa = 4;
    mqr_tx_push(tx, &config);
}

static void modulate_subframe(mqr_tx *tx, int seq)
{
    subframe_record *rec = &tx->records[seq];
    int nslot = mqr_tx_symbols_per_slot(tx->cp_ext);
    int n_fft = tx->fft_size;
    double *re = (double *)malloc((size_t)n_fft * sizeof(double));
    double *im = (double *)malloc((size_t)n_fft * sizeof(double));
    int p, sym, sc, i;

    for (p = 0; p < MQR_TX_MAX_PORTS; p++) {
        int offset = 0;
        for (sym = 0; sym < tx->nsym; sym++) {
            int cp = mqr_tx_cp_length(n_fft, tx->cp_ext, sym % nslot);
            memset(re, 0, (size_t)n_fft * sizeof(double));
            memset(im, 0, (size_t)n_fft * sizeof(double));
            for (sc = 0; sc < tx->nsc; sc++) {
                cplx *value = grid_at(tx, rec->grid, p, sym, sc);
                int bin = sc < 6 * tx->nrb ? n_fft - 6 * tx->nrb + sc : sc - 6 * tx->nrb + 1;
                re[bin] = value->re * rec->amplitude;
                im[bin] = value->im * rec->amplitude;
            }
            mqr_tx_fft(re, im, n_fft, 1);
            for (i = 0; i < cp; i++) {
                tx->tx_time[p][offset + i].re = re[n_fft - cp + i];
                tx->tx_time[p][offset + i].im = im[n_fft - cp + i];
            }
            for (i = 0; i < n_fft; i++) {
                tx->tx_time[p][offset + cp + i].re = re[i];
                tx->tx_time[p][offset + cp + i].im = im[i];
            }
            offset += cp + n_fft;
        }
    }
    free(re);
    free(im);
    free(rec->grid);
    rec->grid = NULL;
    rec->generated = 1;
    tx->last_ports = rec->config.ports;
}

static void transmit_sample(mqr_tx *tx, cplx *out)
{
    int64_t n = tx->tx_next;
    int64_t seq = n / tx->samples_per_subframe;
    int offset = (int)(n % tx->samples_per_subframe);
    int p;

    if (seq != tx->tx_seq) {
        while (tx->num_records <= seq)
            idle_subframe(tx);
        modulate_subframe(tx, (int)seq);
        tx->tx_seq = (int)seq;
    }
    for (p = 0; p < MQR_TX_MAX_PORTS; p++)
        out[p] = tx->tx_time[p][offset];
    tx->tx_next++;
}

static void channel_sample(mqr_tx *tx)
{
    cplx x[MQR_TX_MAX_PORTS];
    int64_t n = tx->ch_next;
    int r, p, t;

    transmit_sample(tx, x);
    for (p = 0; p < MQR_TX_MAX_PORTS; p++)
        tx->tx_hist[p][n % HISTORY] = x[p];
    if (n % FADE_UPDATE == 0 && fading(tx))
        update_gains(tx, n);

    for (r = 0; r < tx->num_rx; r++) {
        cplx y = {0.0, 0.0};
        for (p = 0; p < MQR_TX_MAX_PORTS; p++)
            for (t = 0; t < tx->num_taps; t++) {
                int64_t d = n - tx->taps[r][p][t].delay;
                cplx g = tx->gain[r][p][t];
                cplx v;
                if (d < 0)
                    continue;
                v = tx->tx_hist[p][d % HISTORY];
                y.re += g.re * v.re - g.im * v.im;
                y.im += g.re * v.im + g.im * v.re;
            }
        tx->ch_hist[r][n % HISTORY] = y;
    }
    tx->ch_next++;
}

static int16_t quantize(mqr_tx *tx, double value)
{
    double r = floor(value + 0.5);
    if (r > 32767.0 || r < -32768.0) {
        tx->clipped++;
        r = r > 0.0 ? 32767.0 : -32768.0;
    }
    return (int16_t)r;
}

int64_t mqr_tx_clipped(const mqr_tx *tx)
{
    return tx->clipped;
}

static void count_output(mqr_tx *tx, double value)
{
    int magnitude = (int)fmin(fabs(floor(value + 0.5)), 32768.0);

    tx->out_energy += value * value;
    tx->out_count++;
    if (magnitude > tx->out_peak)
        tx->out_peak = magnitude;
}

void mqr_tx_output_stats(const mqr_tx *tx, int64_t *clipped, double *rms, int *peak)
{
    *clipped = tx->clipped;
    *rms = tx->out_count ? sqrt(tx->out_energy / (double)tx->out_count) : 0.0;
    *peak = tx->out_peak;
}

int mqr_tx_step(mqr_tx *tx, uint32_t *samples)
{
    int64_t m = tx->out_next;
    double position = (double)m * (1.0 + tx->channel.drift_ppm * 1e-6);
    int64_t whole = (int64_t)floor(position);
    int phase = (int)floor((position - (double)whole) * RESAMPLE_PHASES);
    double cfo_phase = 2.0 * M_PI * tx->channel.cfo_hz * (double)m / (30.72e6 * tx->fft_size / 2048.0);
    double noise_sigma = 0.0;
    int r, k;

    if (phase >= RESAMPLE_PHASES)
        phase = RESAMPLE_PHASES - 1;
    while (tx->ch_next <= whole + RESAMPLE_TAPS / 2)
        channel_sample(tx);
    if (tx->channel.snr_db < MQR_TX_NO_NOISE)
        noise_sigma = sqrt(pow(10.0, -tx->channel.snr_db / 10.0) / 2.0);

    for (r = 0; r < tx->num_rx; r++) {
        cplx y = {0.0, 0.0};
        double c = cos(cfo_phase), s = sin(cfo_phase);
        double out_re, out_im;
        if (phase == 0 && tx->channel.drift_ppm == 0.0) {
            y = tx->ch_hist[r][whole % HISTORY];
        } else {
            for (k = 0; k < RESAMPLE_TAPS; k++) {
                int64_t index = whole + k - RESAMPLE_TAPS / 2 + 1;
                double w = tx->resample_table[phase][k];
                if (index < 0)
                    continue;
                y.re += w * tx->ch_hist[r][index % HISTORY].re;
                y.im += w * tx->ch_hist[r][index % HISTORY].im;
            }
        }
        out_re = y.re * c - y.im * s;
        out_im = y.re * s + y.im * c;
        if (noise_sigma > 0.0) {
            out_re += noise_sigma * gaussian(&tx->rng_noise);
            out_im += noise_sigma * gaussian(&tx->rng_noise);
        }
        tx->exact_re[r] = out_re * tx->scale;
        tx->exact_im[r] = out_im * tx->scale;
        count_output(tx, tx->exact_re[r]);
        count_output(tx, tx->exact_im[r]);
        samples[r] = (uint32_t)(uint16_t)quantize(tx, out_re * tx->scale) |
                     ((uint32_t)(uint16_t)quantize(tx, out_im * tx->scale) << 16);
    }
    tx->out_next++;
    return 0;
}
