#ifndef MQR_TX_H
#define MQR_TX_H

#include <stdint.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#ifdef __cplusplus
extern "C" {
#endif

#define MQR_TX_MAX_PORTS 4
#define MQR_TX_MAX_RX 4
#define MQR_TX_MAX_LAYERS 4
#define MQR_TX_NRB_MAX 110
#define MQR_TX_MAX_SYM 14
#define MQR_TX_NO_NOISE 200.0

/* channel profiles */
#define MQR_TX_CHANNEL_FLAT 0
#define MQR_TX_CHANNEL_MULTIPATH 1
#define MQR_TX_CHANNEL_RANK_ONE 2   /* flat, every receive antenna sees the same port gains */
#define MQR_TX_CHANNEL_UNITARY 3    /* flat, rows and columns of a scaled DFT matrix */
#define MQR_TX_CHANNEL_FLAT_FADING 4 /* one tap fading at the Doppler frequency */
#define MQR_TX_CHANNEL_EQUAL_PATHS 5 /* static, five equal taps one sample apart */

/* codes as in the descriptor */
#define MQR_TX_SCHEME_SINGLE 0
#define MQR_TX_SCHEME_TXDIV 1
#define MQR_TX_SCHEME_CLSM 2
#define MQR_TX_SCHEME_OLSM 3

typedef struct mqr_tx mqr_tx;

typedef struct {
    int sf;
    int ports;        /* 1, 2 or 4 */
    int cfi;          /* first PDSCH symbol */
    int scheme;
    int layers;       /* 1 to 4 */
    int mod[2];       /* 0 QPSK to 3 256QAM, per codeword */
    int pmi;
    int pa;           /* descriptor code 0 to 7 */
    int pb;           /* 0 to 3 */
    uint32_t rb[4];   /* RB n in bit n mod 32 of rb[n / 32] */
} mqr_tx_subframe;

typedef struct {
    double doppler_hz;
    double cfo_hz;
    double drift_ppm;
    double snr_db;       /* CRS EPRE over noise per RE; MQR_TX_NO_NOISE or more for none */
    double backoff_db;   /* nominal RMS below full scale */
    int profile;
} mqr_tx_channel;

/* one PDSCH RE as the receiver must report it */
typedef struct {
    uint8_t sym;
    uint16_t sc;
    uint8_t layers;
    uint8_t nbits[MQR_TX_MAX_LAYERS];
    uint8_t bits[MQR_TX_MAX_LAYERS];   /* bit b(i) of the layer in bit i */
} mqr_tx_group;

mqr_tx *mqr_tx_new(uint64_t seed, int bw, int cp_ext, int cell_id, int num_rx, int first_sf);
void mqr_tx_free(mqr_tx *tx);
void mqr_tx_set_channel(mqr_tx *tx, const mqr_tx_channel *channel);
/* TDD places the PSS and SSS of frame structure type 2; every subframe stays a downlink subframe */
void mqr_tx_set_tdd(mqr_tx *tx, int tdd);
/* for the subframes pushed after the call: the control region holds only the CRS and the PCFICH (random
   QPSK on port 0), and the transmit level is raised by level_db, which mqr_tx_scale and
   mqr_tx_true_channel leave out */
void mqr_tx_set_control(mqr_tx *tx, int sparse);
void mqr_tx_set_level(mqr_tx *tx, double level_db);
/* for the subframes pushed after the call: PDSCH in symbols below this count only, as in a subframe of NSYM
   downlink symbols; 0 for every symbol */
void mqr_tx_set_pdsch_symbols(mqr_tx *tx, int symbols);
const char *mqr_tx_error(const mqr_tx *tx);

/* queue the next subframe of the stream; returns its sequence number or -1 */
int mqr_tx_push(mqr_tx *tx, const mqr_tx_subframe *subframe);

/* advance the stream by one sample; samples[rx] holds I in 15:0 and Q in 31:16 */
int mqr_tx_step(mqr_tx *tx, uint32_t *samples);
/* the last sample of one antenna before its rounding to 16 bits */
void mqr_tx_exact(const mqr_tx *tx, int rx, double *re, double *im);
int64_t mqr_tx_position(const mqr_tx *tx);
/* I and Q parts of the samples so far that were saturated to 16 bits */
int64_t mqr_tx_clipped(const mqr_tx *tx);
/* the sample value of a unit-power channel output */
double mqr_tx_scale(const mqr_tx *tx);
/* channel of a port at a receive antenna on every subcarrier of a pushed subframe's symbol */
void mqr_tx_true_channel(const mqr_tx *tx, int seq, int sym, int rx, int port, double *re, double *im);
int mqr_tx_samples_per_subframe(const mqr_tx *tx);
/* samples of every antenna sent so far: components clipped at 16 bits, rms per component, largest magnitude */
void mqr_tx_output_stats(const mqr_tx *tx, int64_t *clipped, double *rms, int *peak);

/* records of a pushed subframe */
int mqr_tx_record_groups(const mqr_tx *tx, int seq);
const mqr_tx_group *mqr_tx_record_group(const mqr_tx *tx, int seq, int index);
int mqr_tx_record_symbol_groups(const mqr_tx *tx, int seq, int sym);
int mqr_tx_record_sf(const mqr_tx *tx, int seq);
void mqr_tx_record_release(mqr_tx *tx, int seq);

/* 3GPP tables shared with the self test */
int mqr_tx_nrb(int bw);
int mqr_tx_fft_size(int bw);
int mqr_tx_symbols_per_slot(int cp_ext);
int mqr_tx_cp_length(int fft_size, int cp_ext, int sym_in_slot);
void mqr_tx_gold(uint32_t c_init, int length, uint8_t *out);
void mqr_tx_modulate(int mod, unsigned bits, double *re, double *im);
int mqr_tx_bits_per_symbol(int mod);
void mqr_tx_pss(int nid2, double *re, double *im);
void mqr_tx_sss(int nid1, int nid2, int sf5, double *out);
int mqr_tx_crs_port(int cell_id, int ports, int cp_ext, int sym, int sc);
int mqr_tx_fft(double *re, double *im, int n, int inverse);
int mqr_tx_codewords(int layers);
int mqr_tx_codeword_layers(int layers, int codeword);
int mqr_tx_layer_codeword(int layers, int layer, int *slot);
int mqr_tx_precoder(int ports, int scheme, int layers, int pmi, int index, double w_re[4][4], double w_im[4][4]);

#ifdef __cplusplus
}
#endif

#endif
