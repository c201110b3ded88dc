#include <stdint.h>
#include <string.h>

#include "mqr_tx.h"

#ifdef __cplusplus
extern "C" {
#endif

void *mqr_tx_dpi_new(int seed, int bw, int cp_ext, int cell_id, int num_rx, int first_sf)
{
    return mqr_tx_new((uint64_t)(uint32_t)seed, bw, cp_ext, cell_id, num_rx, first_sf);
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

#ifdef __cplusplus
}
#endif
