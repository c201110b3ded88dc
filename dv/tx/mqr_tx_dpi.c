#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../model/mqr_model.h"
#include "mqr_tx.h"

#ifdef __cplusplus
extern "C" {
#endif

/* the samples that a transmitter gave the driver, kept for the exact computation */
#define RECORDERS 8
#define SUBFRAME_SAMPLES 30720
#define SUBFRAMES_MAX 16

typedef struct {
    int sym, rx, m, port;
    double re, im;
} crs_take_t;

typedef struct {
    const void *handle;
    int num_rx;
    int64_t stepped;
    /* recorded from sample first to first + count - 1 */
    int64_t first, count;
    int16_t (*raw)[MQR_TX_MAX_RX][2];
    double (*unrounded)[MQR_TX_MAX_RX][2];
    /* per recorded subframe: the windows as the design placed them, the layer points of the
       design and of the exact computation, and the design's CRS REs */
    int64_t window_first[SUBFRAMES_MAX][MQR_EXACT_SYMBOLS];
    uint32_t window_phase[SUBFRAMES_MAX][MQR_EXACT_SYMBOLS];
    uint32_t window_freq[SUBFRAMES_MAX][MQR_EXACT_SYMBOLS];
    int window_adv[SUBFRAMES_MAX][MQR_EXACT_SYMBOLS];
    int window_known[SUBFRAMES_MAX][MQR_EXACT_SYMBOLS];
    double (*exact_points[SUBFRAMES_MAX])[MQR_MODEL_LAYERS][2];
    int exact_groups[SUBFRAMES_MAX];
    int32_t (*got[SUBFRAMES_MAX])[MQR_MODEL_LAYERS][2];
    int got_groups[SUBFRAMES_MAX];
    crs_take_t *crs[SUBFRAMES_MAX];
    int crs_count[SUBFRAMES_MAX], crs_size[SUBFRAMES_MAX];
    /* level of every subframe from the unrounded samples */
    double energy[SUBFRAMES_MAX];
    int64_t energy_count[SUBFRAMES_MAX];
    double peak[SUBFRAMES_MAX];
} recorder_t;

static recorder_t recorders[RECORDERS];

static recorder_t *recorder_of(const void *handle)
{
    int i;

    for (i = 0; i < RECORDERS; i++)
        if (recorders[i].handle == handle)
            return &recorders[i];
    return NULL;
}

static void recorder_clear(recorder_t *r)
{
    int s;

    free(r->raw);
    free(r->unrounded);
    for (s = 0; s < SUBFRAMES_MAX; s++) {
        free(r->exact_points[s]);
        free(r->got[s]);
        free(r->crs[s]);
    }
    memset(r, 0, sizeof *r);
}

void *mqr_tx_dpi_new(int seed, int bw, int cp_ext, int cell_id, int num_rx, int first_sf)
{
    mqr_tx *tx = mqr_tx_new((uint64_t)(uint32_t)seed, bw, cp_ext, cell_id, num_rx, first_sf);
    recorder_t *r = recorder_of(NULL);
    int i;

    /* with every slot taken the transmitter keeps no samples, and the exact computation of
       its subframes reports that */
    if (!tx || !r)
        return tx;
    r->handle = tx;
    r->num_rx = num_rx;
    for (i = 0; i < SUBFRAMES_MAX; i++)
        r->peak[i] = 0.0;
    return tx;
}

void mqr_tx_dpi_free(void *handle)
{
    recorder_t *r = recorder_of(handle);

    if (r)
        recorder_clear(r);
    mqr_tx_free((mqr_tx *)handle);
}

void mqr_tx_dpi_channel(void *handle, int profile, double doppler_hz, double cfo_hz, double drift_ppm,
                        double snr_db, double backoff_db)
{
    mqr_tx_channel channel;

    channel.profile = profile;
    channel.doppler_hz = doppler_hz;
    channel.cfo_hz = cfo_hz;
    channel.drift_ppm = drift_ppm;
    channel.snr_db = snr_db;
    channel.backoff_db = backoff_db;
    mqr_tx_set_channel((mqr_tx *)handle, &channel);
}

void mqr_tx_dpi_tdd(void *handle, int tdd)
{
    mqr_tx_set_tdd((mqr_tx *)handle, tdd);
}

void mqr_tx_dpi_control(void *handle, int sparse)
{
    mqr_tx_set_control((mqr_tx *)handle, sparse);
}

void mqr_tx_dpi_pdsch_symbols(void *handle, int symbols)
{
    mqr_tx_set_pdsch_symbols((mqr_tx *)handle, symbols);
}

void mqr_tx_dpi_level(void *handle, double level_db)
{
    mqr_tx_set_level((mqr_tx *)handle, level_db);
}

int mqr_tx_dpi_push(void *handle, int ports, int cfi, int scheme, int layers, int mod0, int mod1, int pmi, int pa,
                    int pb, int rb0, int rb1, int rb2, int rb3)
{
    mqr_tx_subframe config;

    memset(&config, 0, sizeof(config));
    config.ports = ports;
    config.cfi = cfi;
    config.scheme = scheme;
    config.layers = layers;
    config.mod[0] = mod0;
    config.mod[1] = mod1;
    config.pmi = pmi;
    config.pa = pa;
    config.pb = pb;
    config.rb[0] = (uint32_t)rb0;
    config.rb[1] = (uint32_t)rb1;
    config.rb[2] = (uint32_t)rb2;
    config.rb[3] = (uint32_t)rb3;
    return mqr_tx_push((mqr_tx *)handle, &config);
}

const char *mqr_tx_dpi_error(void *handle)
{
    return mqr_tx_error((mqr_tx *)handle);
}

int mqr_tx_dpi_step(void *handle, int *lane0, int *lane1, int *lane2, int *lane3)
{
    uint32_t samples[MQR_TX_MAX_RX] = {0, 0, 0, 0};
    int status = mqr_tx_step((mqr_tx *)handle, samples);
    recorder_t *r = recorder_of(handle);

    if (r) {
        int64_t index = r->stepped++;
        int64_t seq = index / SUBFRAME_SAMPLES;
        int rx;

        for (rx = 0; rx < r->num_rx; rx++) {
            double re, im;

            mqr_tx_exact((const mqr_tx *)handle, rx, &re, &im);
            if (seq < SUBFRAMES_MAX) {
                r->energy[seq] += re * re + im * im;
                r->energy_count[seq] += 2;
                if (fabs(re) > r->peak[seq])
                    r->peak[seq] = fabs(re);
                if (fabs(im) > r->peak[seq])
                    r->peak[seq] = fabs(im);
            }
            if (index >= r->first && index < r->first + r->count) {
                r->raw[index - r->first][rx][0] = (int16_t)(samples[rx] & 0xffff);
                r->raw[index - r->first][rx][1] = (int16_t)(samples[rx] >> 16);
                r->unrounded[index - r->first][rx][0] = re;
                r->unrounded[index - r->first][rx][1] = im;
            }
        }
    }

    *lane0 = (int)samples[0];
    *lane1 = (int)samples[1];
    *lane2 = (int)samples[2];
    *lane3 = (int)samples[3];
    return status;
}

int mqr_tx_dpi_clipped(void *handle)
{
    int64_t clipped = mqr_tx_clipped((mqr_tx *)handle);

    return clipped > 0x7fffffff ? 0x7fffffff : (int)clipped;
}

int mqr_tx_dpi_samples_per_subframe(void *handle)
{
    return mqr_tx_samples_per_subframe((mqr_tx *)handle);
}

int mqr_tx_dpi_groups(void *handle, int seq)
{
    return mqr_tx_record_groups((mqr_tx *)handle, seq);
}

int mqr_tx_dpi_symbol_groups(void *handle, int seq, int sym)
{
    return mqr_tx_record_symbol_groups((mqr_tx *)handle, seq, sym);
}

/* bits of layer i in bits 8i+7:8i, bit counts in bits 4i+3:4i */
int mqr_tx_dpi_group(void *handle, int seq, int index, int *sym, int *sc, int *layers, int *bits, int *nbits)
{
    const mqr_tx_group *group = mqr_tx_record_group((mqr_tx *)handle, seq, index);
    int layer;

    if (!group)
        return -1;
    *sym = group->sym;
    *sc = group->sc;
    *layers = group->layers;
    *bits = 0;
    *nbits = 0;
    for (layer = 0; layer < group->layers; layer++) {
        *bits |= (int)((uint32_t)group->bits[layer] << (8 * layer));
        *nbits |= group->nbits[layer] << (4 * layer);
    }
    return 0;
}

int mqr_tx_dpi_sf(void *handle, int seq)
{
    return mqr_tx_record_sf((mqr_tx *)handle, seq);
}

/* the true channel of one RE; the channel of a whole symbol is kept per transmitter */
#define TRUE_CHANNEL_CACHE 2

typedef struct {
    const void *handle;
    int seq, sym;
    double re[MQR_TX_MAX_RX][MQR_TX_MAX_PORTS][12 * MQR_TX_NRB_MAX];
    double im[MQR_TX_MAX_RX][MQR_TX_MAX_PORTS][12 * MQR_TX_NRB_MAX];
} true_channel_t;

void mqr_tx_dpi_true_channel(void *handle, int seq, int sym, int rx, int port, int sc, double *re, double *im)
{
    static true_channel_t cache[TRUE_CHANNEL_CACHE];
    static int next;
    true_channel_t *entry = NULL;
    int i, r, p;

    for (i = 0; i < TRUE_CHANNEL_CACHE; i++)
        if (cache[i].handle == handle)
            entry = &cache[i];
    if (!entry) {
        entry = &cache[next];
        next = (next + 1) % TRUE_CHANNEL_CACHE;
        entry->handle = handle;
        entry->seq = -1;
    }
    if (entry->seq != seq || entry->sym != sym) {
        for (r = 0; r < MQR_TX_MAX_RX; r++)
            for (p = 0; p < MQR_TX_MAX_PORTS; p++)
                mqr_tx_true_channel((const mqr_tx *)handle, seq, sym, r, p, entry->re[r][p], entry->im[r][p]);
        entry->seq = seq;
        entry->sym = sym;
    }
    *re = entry->re[rx & 3][port & 3][sc];
    *im = entry->im[rx & 3][port & 3][sc];
}

void mqr_tx_dpi_output_stats(void *handle, int64_t *clipped, double *rms, int *peak)
{
    mqr_tx_output_stats((const mqr_tx *)handle, clipped, rms, peak);
}

void mqr_tx_dpi_release(void *handle, int seq)
{
    mqr_tx_record_release((mqr_tx *)handle, seq);
}

/* exact computation of the subframes first_seq to last_seq */
int mqr_tx_dpi_record(void *handle, int first_seq, int last_seq)
{
    recorder_t *r = recorder_of(handle);
    int s;

    if (!r || first_seq < 0 || last_seq >= SUBFRAMES_MAX || last_seq < first_seq || r->stepped > 0)
        return -1;
    free(r->raw);
    free(r->unrounded);
    r->first = (int64_t)first_seq * SUBFRAME_SAMPLES;
    r->count = (int64_t)(last_seq - first_seq + 1) * SUBFRAME_SAMPLES;
    r->raw = calloc((size_t)r->count, sizeof *r->raw);
    r->unrounded = calloc((size_t)r->count, sizeof *r->unrounded);
    for (s = 0; s < SUBFRAMES_MAX; s++)
        memset(r->window_known[s], 0, sizeof r->window_known[s]);
    return r->raw && r->unrounded ? 0 : -1;
}

/* sample 0 of the symbol's window is transmitter sample first, at oscillator phase phase, and
   each later sample of the window adds freq */
void mqr_tx_dpi_window(void *handle, int seq, int sym, int64_t first, int phase, int freq, int adv)
{
    recorder_t *r = recorder_of(handle);

    if (!r || seq < 0 || seq >= SUBFRAMES_MAX || sym < 0 || sym >= MQR_EXACT_SYMBOLS)
        return;
    r->window_first[seq][sym] = first;
    r->window_phase[seq][sym] = (uint32_t)phase;
    r->window_freq[seq][sym] = (uint32_t)freq;
    r->window_adv[seq][sym] = adv;
    r->window_known[seq][sym] = 1;
}

/* a CRS RE of the design, in units of the 16-bit input */
void mqr_tx_dpi_crs(void *handle, int seq, int sym, int rx, int port, int m, double re, double im)
{
    recorder_t *r = recorder_of(handle);
    crs_take_t *take;

    if (!r || seq < 0 || seq >= SUBFRAMES_MAX)
        return;
    if (r->crs_count[seq] == r->crs_size[seq]) {
        int size = r->crs_size[seq] ? 2 * r->crs_size[seq] : 4096;
        crs_take_t *grown = realloc(r->crs[seq], (size_t)size * sizeof *grown);

        if (!grown)
            return;
        r->crs[seq] = grown;
        r->crs_size[seq] = size;
    }
    take = &r->crs[seq][r->crs_count[seq]++];
    take->sym = sym;
    take->rx = rx;
    take->port = port;
    take->m = m;
    take->re = re;
    take->im = im;
}

/* one symbol of every antenna from the recorded samples: the 16-bit ones rotated by the receiver's
   oscillator phase, or the unrounded ones rotated back by the transmitter's offset */
static int exact_symbols(recorder_t *r, mqr_exact_t *e, int seq, int sym, double gain, int unrounded,
                         double cfo_hz)
{
    static double window[MQR_EXACT_FFT][2];
    int64_t first = r->window_first[seq][sym];
    int rx, p;

    if (!r->window_known[seq][sym])
        return -1;
    if (first < r->first || first + MQR_EXACT_FFT > r->first + r->count || first + MQR_EXACT_FFT > r->stepped)
        return -2;
    for (rx = 0; rx < r->num_rx; rx++) {
        for (p = 0; p < MQR_EXACT_FFT; p++) {
            int64_t i = first + p - r->first;
            double x[2];

            if (unrounded) {
                x[0] = r->unrounded[i][rx][0] * gain;
                x[1] = r->unrounded[i][rx][1] * gain;
                mqr_exact_rotate(2.0 * M_PI * cfo_hz * (double)(first + p) / 30.72e6, x, window[p]);
            } else {
                uint32_t phase = r->window_phase[seq][sym] + (uint32_t)p * r->window_freq[seq][sym];

                x[0] = r->raw[i][rx][0] * gain;
                x[1] = r->raw[i][rx][1] * gain;
                mqr_exact_rotate(mqr_exact_angle(phase), x, window[p]);
            }
        }
        mqr_exact_symbol(e, sym, rx, (const double (*)[2])window, r->window_adv[seq][sym]);
    }
    return 0;
}

static int exact_subframe(recorder_t *r, mqr_exact_t *e, int seq, double gain, int unrounded, double cfo_hz,
                          double (*points)[MQR_MODEL_LAYERS][2], int groups)
{
    const mqr_tx *tx = (const mqr_tx *)r->handle;
    int ports_code = e->ports == 1 ? 0 : e->ports == 2 ? 1 : 2;
    int needed[MQR_EXACT_SYMBOLS] = {0};
    int sym, index, status;

    for (index = 0; index < groups; index++)
        needed[mqr_tx_record_group(tx, seq, index)->sym] = 1;
    /* the symbols from NSYM on leave no window */
    for (sym = 0; sym < e->nsym && sym < MQR_EXACT_SYMBOLS; sym++)
        if (mqr_model_crs_group(ports_code, 0, sym) >= 0)
            needed[sym] = 1;
    for (sym = 0; sym < MQR_EXACT_SYMBOLS; sym++) {
        if (!needed[sym])
            continue;
        status = exact_symbols(r, e, seq, sym, gain, unrounded, cfo_hz);
        if (status)
            return status;
        if (sym < e->nsym && mqr_model_crs_group(ports_code, 0, sym) >= 0)
            mqr_exact_estimate(e, sym);
    }
    for (index = 0; index < groups; index++) {
        const mqr_tx_group *g = mqr_tx_record_group(tx, seq, index);
        double w_re[4][4], w_im[4][4], x[MQR_MODEL_LAYERS][2];

        memset(w_re, 0, sizeof w_re);
        memset(w_im, 0, sizeof w_im);
        if (mqr_exact_is_spatial(e->scheme)) {
            mqr_tx_precoder(e->ports, e->scheme, e->layers, e->pmi, index, w_re, w_im);
            mqr_exact_point(e, index, g->sym, g->sc, 0, 0, (const double (*)[4])w_re, (const double (*)[4])w_im, x);
            memcpy(points[index], x, sizeof x);
        } else if (e->ports > 1) {
            const mqr_tx_group *second = mqr_tx_record_group(tx, seq, index + 1);

            if (!second)
                return -3;
            mqr_exact_point(e, index, g->sym, g->sc, second->sym, second->sc, (const double (*)[4])w_re,
                            (const double (*)[4])w_im, x);
            memset(points[index], 0, sizeof points[index]);
            memset(points[index + 1], 0, sizeof points[index + 1]);
            memcpy(points[index][0], x[0], sizeof x[0]);
            memcpy(points[index + 1][0], x[1], sizeof x[1]);
            index++;
        } else {
            mqr_exact_point(e, index, g->sym, g->sc, 0, 0, (const double (*)[4])w_re, (const double (*)[4])w_im, x);
            memcpy(points[index], x, sizeof x);
        }
    }
    return 0;
}

/*
 * the exact computation of a subframe from the 16-bit samples, and its self check from the
 * unrounded ones: self_worst is the largest distance of a self-check point from its transmitted
 * point, and crs_worst_db the lowest ratio, over the CRS symbols and antennas taken, of the
 * exact symbol's mean RE power to the mean squared distance of the design's CRS REs from the
 * exact ones; both distances in LSB of 2^-frac. Returns 0, or -1 for a window not given, -2
 * for samples not recorded, -3 for an unpaired SFBC RE and -4 for no memory.
 */
int mqr_tx_dpi_exact(void *handle, int seq, int cell_id, int sf, int nsym, int ports, int scheme, int layers,
                     int pmi, int pa, int pb, int gain_word, double cfo_hz, int frac, double *self_worst,
                     double *crs_worst_db, int *crs_count)
{
    recorder_t *r = recorder_of(handle);
    const mqr_tx *tx = (const mqr_tx *)handle;
    double (*check)[MQR_MODEL_LAYERS][2];
    double lsb = ldexp(1.0, frac), gain = gain_word / 4096.0;
    mqr_exact_t *e;
    int groups, index, layer, status, i;
    double power[MQR_EXACT_SYMBOLS][MQR_MODEL_ANTENNAS] = {{0}};
    double error[MQR_EXACT_SYMBOLS][MQR_MODEL_ANTENNAS] = {{0}};
    int taken[MQR_EXACT_SYMBOLS][MQR_MODEL_ANTENNAS] = {{0}};

    *self_worst = 0.0;
    *crs_worst_db = 1000.0;
    *crs_count = 0;
    if (!r || seq < 0 || seq >= SUBFRAMES_MAX)
        return -1;
    groups = mqr_tx_record_groups(tx, seq);
    free(r->exact_points[seq]);
    r->exact_points[seq] = calloc((size_t)groups + 1, sizeof *r->exact_points[seq]);
    check = calloc((size_t)groups + 1, sizeof *check);
    e = mqr_exact_new();
    if (!r->exact_points[seq] || !check || !e) {
        free(check);
        mqr_exact_free(e);
        return -4;
    }
    r->exact_groups[seq] = groups;
    e->cell_id = cell_id;
    e->sf = sf;
    e->nsym = nsym;
    e->ports = ports;
    e->scheme = scheme;
    e->layers = layers;
    e->pmi = pmi;
    e->pa = pa;
    e->pb = pb;
    e->antennas = r->num_rx;

    status = exact_subframe(r, e, seq, gain, 1, cfo_hz, check, groups);
    for (index = 0; !status && index < groups; index++) {
        const mqr_tx_group *g = mqr_tx_record_group(tx, seq, index);

        for (layer = 0; layer < g->layers; layer++) {
            double want_re, want_im, distance;

            mqr_tx_modulate(g->nbits[layer] / 2 - 1, g->bits[layer], &want_re, &want_im);
            distance = fabs(check[index][layer][0] - want_re) * lsb;
            if (fabs(check[index][layer][1] - want_im) * lsb > distance)
                distance = fabs(check[index][layer][1] - want_im) * lsb;
            if (distance > *self_worst)
                *self_worst = distance;
        }
    }
    if (!status)
        status = exact_subframe(r, e, seq, gain, 0, cfo_hz, r->exact_points[seq], groups);

    /* the design's CRS REs against the exact ones of the 16-bit chain */
    if (!status) {
        int ports_code = ports == 1 ? 0 : ports == 2 ? 1 : 2;

        for (i = 0; i < r->crs_count[seq]; i++) {
            const crs_take_t *take = &r->crs[seq][i];
            int sc;

            if (take->sym < 0 || take->sym >= MQR_EXACT_SYMBOLS || take->rx < 0 || take->rx >= r->num_rx ||
                !r->window_known[seq][take->sym])
                continue;
            for (sc = 6 * take->m; sc < 6 * take->m + 6 && sc < MQR_EXACT_SC; sc++)
                if (mqr_model_crs_port(cell_id, ports_code, 0, sf, take->sym, sc) == take->port) {
                    const double *x = e->re[take->sym][take->rx][sc];

                    error[take->sym][take->rx] +=
                        (take->re - x[0]) * (take->re - x[0]) + (take->im - x[1]) * (take->im - x[1]);
                    taken[take->sym][take->rx]++;
                    (*crs_count)++;
                }
        }
        for (i = 0; i < MQR_EXACT_SYMBOLS * r->num_rx; i++) {
            int sym = i / r->num_rx, rx = i % r->num_rx, sc;
            double ratio;

            if (!taken[sym][rx])
                continue;
            for (sc = 0; sc < MQR_EXACT_SC; sc++)
                power[sym][rx] += e->re[sym][rx][sc][0] * e->re[sym][rx][sc][0] +
                                  e->re[sym][rx][sc][1] * e->re[sym][rx][sc][1];
            power[sym][rx] /= MQR_EXACT_SC;
            error[sym][rx] /= taken[sym][rx];
            ratio = error[sym][rx] > 0.0 ? 10.0 * log10(power[sym][rx] / error[sym][rx]) : 999.0;
            if (ratio < *crs_worst_db)
                *crs_worst_db = ratio;
        }
    }
    free(check);
    mqr_exact_free(e);
    return status;
}

/* a layer point of the exact computation, on the unit-power constellation */
int mqr_tx_dpi_exact_point(void *handle, int seq, int index, int layer, double *re, double *im)
{
    recorder_t *r = recorder_of(handle);

    *re = 0.0;
    *im = 0.0;
    if (!r || seq < 0 || seq >= SUBFRAMES_MAX || !r->exact_points[seq] || index < 0 ||
        index >= r->exact_groups[seq] || layer < 0 || layer >= MQR_MODEL_LAYERS)
        return -1;
    *re = r->exact_points[seq][index][layer][0];
    *im = r->exact_points[seq][index][layer][1];
    return 0;
}

/* an equalized layer point of the design, in LSB */
int mqr_tx_dpi_got(void *handle, int seq, int index, int layer, int re, int im)
{
    recorder_t *r = recorder_of(handle);

    if (!r || seq < 0 || seq >= SUBFRAMES_MAX || layer < 0 || layer >= MQR_MODEL_LAYERS)
        return -1;
    if (!r->got[seq]) {
        r->got_groups[seq] = mqr_tx_record_groups((const mqr_tx *)handle, seq);
        r->got[seq] = calloc((size_t)r->got_groups[seq] + 1, sizeof *r->got[seq]);
        if (!r->got[seq])
            return -1;
    }
    if (index < 0 || index >= r->got_groups[seq])
        return -1;
    r->got[seq][index][layer][0] = re;
    r->got[seq][index][layer][1] = im;
    return 0;
}

int mqr_tx_dpi_got_of(void *handle, int seq, int index, int layer, int *re, int *im)
{
    recorder_t *r = recorder_of(handle);

    *re = 0;
    *im = 0;
    if (!r || seq < 0 || seq >= SUBFRAMES_MAX || !r->got[seq] || index < 0 || index >= r->got_groups[seq] ||
        layer < 0 || layer >= MQR_MODEL_LAYERS)
        return -1;
    *re = r->got[seq][index][layer][0];
    *im = r->got[seq][index][layer][1];
    return 0;
}

/* rms per component and largest component of the unrounded samples of a subframe */
void mqr_tx_dpi_level_of(void *handle, int seq, double *rms, double *peak)
{
    recorder_t *r = recorder_of(handle);

    *rms = 0.0;
    *peak = 0.0;
    if (!r || seq < 0 || seq >= SUBFRAMES_MAX || r->energy_count[seq] == 0)
        return;
    *rms = sqrt(r->energy[seq] / (double)r->energy_count[seq]);
    *peak = r->peak[seq];
}

/* draw every sample up to the end of subframe last_seq */
int mqr_tx_dpi_run_to(void *handle, int last_seq)
{
    recorder_t *r = recorder_of(handle);
    int lanes[4];

    if (!r)
        return -1;
    while (r->stepped < (int64_t)(last_seq + 1) * SUBFRAME_SAMPLES)
        if (mqr_tx_dpi_step(handle, &lanes[0], &lanes[1], &lanes[2], &lanes[3]) != 0)
            return -1;
    return 0;
}

#ifdef __cplusplus
}
#endif
