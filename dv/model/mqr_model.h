#ifndef MQR_MODEL_H
#define MQR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define MQR_FFT_MAX 2048
#define MQR_MODEL_ANTENNAS 4
#define MQR_MODEL_PORTS 4
#define MQR_MODEL_CRS_MAX 200
#define MQR_MODEL_LAYERS 4
/* fraction bits of the equalized-point word */
#define MQR_MODEL_EQ_FRAC 9

#define MQR_SCHEME_SINGLE 0
#define MQR_SCHEME_TXDIV 1
#define MQR_SCHEME_CLSM 2
#define MQR_SCHEME_OLSM 3

#define MQR_EQ_MRC 0
#define MQR_EQ_SFBC 1
#define MQR_EQ_FSTD 2
#define MQR_EQ_ZERO 3

/* subframe context fields */
typedef struct {
    int sf, nsym, bw, ports, cfi, scheme, layers, mod0, mod1, pmi, pa, pb;
    uint32_t rb[4];
} mqr_ctx_t;

uint64_t mqr_model_bits(const uint32_t *words, int lsb, int width);
void mqr_model_ctx_unpack(const uint32_t *words, mqr_ctx_t *ctx);
int mqr_model_nrb(int bw);
int mqr_model_ports(int ports_code);

/* front end: the 19-bit conditioned component, and the 16-bit one of the half-band chain in search */
int mqr_model_fe_condition(int x, int fill, int shift, int gain, int32_t *acc, int *search);
int mqr_model_fe_halfband_stages(int rate);
int mqr_model_fe_halfband_delay(int rate);
int mqr_model_fe_halfband(const int *w);
uint32_t mqr_model_fe_time_add(uint32_t stamp, int delta);

/* tracking; the derotator takes and gives 19-bit components */
void mqr_model_trk_rotate(uint32_t phase, int xi, int xq, int *yi, int *yq);
/* cosine and sine of the derotator at a phase, 27-bit, in units of 2^-25 */
void mqr_model_trk_cos_sin(uint32_t phase, int32_t *cosine, int32_t *sine);
/* eighth-wave pair Tc[k], Ts[k], and the fine tables F[m], E[m], H[m] */
void mqr_model_trk_coarse(int k, int *tc, int *ts);
void mqr_model_trk_fine(int m, int *f, int *e, int *h);
/* the correlator's 16-bit sample of a td word, bits 18:3 of each part, I low */
uint32_t mqr_model_trk_corr_sample(uint64_t word);
/* vectoring cordic of (x, y), 24-bit signed inputs, angle in 2^-16 turn */
int mqr_model_trk_angle(int32_t x, int32_t y);

/* tracking loops, state of one carrier; e is the timing error of the last update,
   and ref the et of the first update after the start, once have_ref is set */
typedef struct {
    int32_t rf, cf, rt, tm, e, ref, have_ref;
} mqr_trk_loop_t;

void mqr_model_trk_corr(int64_t *sum_re, int64_t *sum_im, uint32_t y, uint32_t s);
int mqr_model_trk_acq_shift(int64_t sum_re, int64_t sum_im);
int mqr_model_trk_acq_angle(int64_t sum_re, int64_t sum_im);
int mqr_model_trk_cfo(int alpha);
/* angle of a 40-bit statistic, I in bits 19:0 and Q in bits 39:20 */
int mqr_model_trk_stat_angle(uint64_t stat);
int mqr_model_trk_freq_gain(int cpext, int sym);
int mqr_model_trk_freq_error(int alpha, int cpext, int sym);
int mqr_model_trk_time_error(int beta, int nsize);
/* 1 when statistics of CRS symbol sym enter the loops */
int mqr_model_trk_stat_taken(int corrected, uint32_t fill_windows, int sym);
/* gains as in LOOP_GAIN; returns the slip, +1, -1 or 0 */
int mqr_model_trk_loop_update(mqr_trk_loop_t *loop, int ef, int et, int slip, int gains);
int mqr_model_trk_freq_word(int freq_init, int cfo, int cf);

/* conditioned sample word of the fe and td streams: 19-bit I in bits 18:0, Q in bits 37:19 */
int32_t mqr_model_cond_i(uint64_t word);
int32_t mqr_model_cond_q(uint64_t word);
uint64_t mqr_model_cond_pack(int32_t i_part, int32_t q_part);

/* fft; in holds td words, the bins leave with six fraction bits */
/* mqr_model_fft is mqr_model_fft_sparse with an occupancy term of 0 */
int mqr_model_fft(int nsize, const uint64_t *in, int32_t *out_re, int32_t *out_im);
int mqr_model_fft_sparse(int nsize, int occupancy, const uint64_t *in, int32_t *out_re, int32_t *out_im);
int mqr_model_fft_shift(int n, int occupancy, const uint64_t *in);
/* v / 2^k rounded half to even */
int64_t mqr_model_fft_round(int64_t v, int k);
int mqr_model_fft_rb_count(const uint32_t *rb);
int mqr_model_fft_occupancy(int bw, int ports_code, int cfi, int rb_count, int tdd, int cpext, int sf,
                            int sym);
void mqr_model_fft_twiddle(int m, int32_t *wr, int32_t *wi);
/* symbols with a clipped value so far, and whether the last one had one */
extern long mqr_model_fft_overflows;
extern int mqr_model_fft_saturated;

/* re buffer */
int mqr_model_rb_sc(int nsize, int nrb, int k);
/* ramp removal of 24-bit bin k in place: the 24-bit crs re at the tag exponent less 6, and the
   18-bit data re, which returns its shift s of 0 to 6 for an exponent of the tag's less 6 plus s */
void mqr_model_rb_ramp_crs(int nsize, int adv, int k, int32_t *re, int32_t *im);
int mqr_model_rb_ramp_data(int nsize, int adv, int k, int32_t *re, int32_t *im);
int mqr_model_crs_group(int ports_code, int cpext, int sym);
int mqr_model_crs_shift(int port, int cpext, int sf, int sym);
int mqr_model_crs_port(int cell_id, int ports_code, int cpext, int sf, int sym, int sc);
int mqr_model_rb_sync_symbol(int tdd, int cpext, int sf, int sym);
int mqr_model_rb_data_symbol(int cfi, int sym);
int mqr_model_rb_is_data(const mqr_ctx_t *ctx, int cell_id, int cpext, int tdd, int sym, int sc);
int mqr_model_est_slot(int port, int ctx_number, int cpext, int sym);

/* crs estimator; 24-bit estimates, exp is the exponent of the estimate word, the symbol's less 6 */
typedef struct {
    int nrb;
    int ports_code;
    int group;
    int exp[MQR_MODEL_ANTENNAS];
    int32_t h_re[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][MQR_MODEL_CRS_MAX];
    int32_t h_im[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][MQR_MODEL_CRS_MAX];
} mqr_crs_symbol_t;

uint32_t mqr_model_crs_cinit(int cell_id, int cpext, int sf, int sym);
int mqr_model_crs_gold(uint32_t cinit, int n);
void mqr_model_crs_ls(int cell_id, int cpext, int sf, int sym, int nrb, int m, int32_t y_re,
                      int32_t y_im, int32_t *h_re, int32_t *h_im);
uint32_t mqr_model_crs_noise_word(const mqr_crs_symbol_t *symbol, int num_antennas);
void mqr_model_crs_power(const mqr_crs_symbol_t *symbol, int num_antennas, uint32_t *rsrp,
                         uint32_t *rssi);
/* previous is NULL when the symbol has no earlier group 0 symbol in its subframe */
void mqr_model_crs_stats(const mqr_crs_symbol_t *symbol, const mqr_crs_symbol_t *previous,
                         int num_antennas, int32_t *freq_re, int32_t *freq_im, int32_t *time_re,
                         int32_t *time_im);

/* interpolator */
#define MQR_INTERP_EXTRAPOLATE 0
/* one tap after the last crs symbol of a group, for the comparison of the two rules only */
#define MQR_INTERP_HOLD 1

/* one in the weights of the interpolator: time, frequency and amplitude */
#define MQR_INTERP_ONE (1 << 24)

/* time taps of a port group for one data symbol: crs symbol, weight b (MQR_INTERP_ONE is
   one; b[1] is 0 with one tap), ordinal among the group's crs symbols and estimate slot */
typedef struct {
    int count;
    int sym[2], b[2], ordinal[2], slot[2];
} mqr_interp_taps_t;

typedef struct {
    int sc, sym, cpext, cell_id, bw, ports_code, scheme, pa, pb;
    mqr_interp_taps_t taps[MQR_MODEL_PORTS];
    /* per antenna, port and tap: estimate word exponent, 24-bit estimates of crs m and m + 1 of the tap's bracket */
    int exp[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2];
    int32_t h0_re[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2], h0_im[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2];
    int32_t h1_re[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2], h1_im[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2];
} mqr_interp_in_t;

/* weights a0 and a1 of each port and tap with 24 fraction bits; v the exact tap sum of each
   antenna and port in units of 2^(E_ap - 24); h_exp the channel exponent c, at least c_min */
typedef struct {
    int m[MQR_MODEL_PORTS][2];
    int w1[MQR_MODEL_PORTS][2];
    int32_t a0[MQR_MODEL_PORTS][2], a1[MQR_MODEL_PORTS][2];
    int64_t v_re[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS], v_im[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS];
    int c_min[MQR_MODEL_ANTENNAS];
    int h_exp[MQR_MODEL_ANTENNAS];
    int32_t h_re[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS], h_im[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS];
} mqr_interp_out_t;

int mqr_model_interp_crs_symbol(int port, int cpext, int sym);
int mqr_model_interp_k0(int port, int cell_id, int cpext, int sym);
void mqr_model_interp_bracket(int nrb, int k0, int sc, int *m_out, int *t_out, int *d_out);
/* round(2^24 t / d) */
int mqr_model_interp_weight(int t, int d);
/* gamma, the amplitude over root two with 24 fraction bits */
int mqr_model_interp_amplitude(int pa, int pb, int ports_code, int scheme, int crs_symbol);
int mqr_model_interp_is_crs_symbol(int ports_code, int cpext, int sym);
/* nsym is the context's number of downlink symbols; returns the tap count */
int mqr_model_interp_taps(int group, int cpext, int nsym, int ctx_number, int sym, int rule,
                          mqr_interp_taps_t *taps);
/* taps from mqr_model_interp_taps; the bracket of tap t comes from its own crs symbol
   (mqr_model_interp_k0 of taps.sym[t]) */
void mqr_model_interp(const mqr_interp_in_t *in, int num_antennas, mqr_interp_out_t *out);

/* equalizer */
typedef struct {
    int32_t y_re[MQR_MODEL_ANTENNAS], y_im[MQR_MODEL_ANTENNAS];
    int y_exp[MQR_MODEL_ANTENNAS];
    int32_t h_re[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS], h_im[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS];
    int h_exp[MQR_MODEL_ANTENNAS];
    uint32_t noise;
} mqr_eq_beat_t;

typedef struct {
    int64_t c1[2], c2[2], g;
    int xe, ge;
} mqr_eq_sums_t;

int mqr_model_eq_mode(int scheme, int ports_code);
int mqr_model_eq_recip_table(int i);
int64_t mqr_model_eq_recip(int x);
/* the solver's reciprocal of a 20-bit x with bit 19 set, close to 2^40 / x */
int mqr_model_eq_recip20_table(int i);
int64_t mqr_model_eq_recip20(int x);
void mqr_model_eq_sums(const mqr_eq_beat_t *beat, int num_antennas, int port_a, int port_b,
                       mqr_eq_sums_t *sums);
void mqr_model_eq_scale(const int64_t *n, int xn, int64_t d, int ed, uint32_t noise, int32_t *x,
                        uint32_t *sinr);
void mqr_model_eq_mrc(const mqr_eq_beat_t *beat, int num_antennas, int32_t *x, uint32_t *sinr);
void mqr_model_eq_pair(const mqr_eq_beat_t *beat0, const mqr_eq_beat_t *beat1, int num_antennas,
                       int port_a, int port_b, int32_t *x0, int32_t *x1, uint32_t *sinr);
/* every layer of a spatial-multiplexing RE; index is the RE's place in the subframe */
void mqr_model_eq_spatial(const mqr_eq_beat_t *beat, int num_antennas, int scheme, int ports_code,
                          int layers_field, int pmi, int index, int32_t *x_re, int32_t *x_im,
                          uint32_t *sinr);

/* mmse solver words; a_off in the order (1,0), (2,0), (2,1), (3,0), (3,1), (3,2) */
typedef struct {
    int layers;
    int32_t a_diag[4], a_off_re[6], a_off_im[6];
    int a_exp;
    int32_t z_re[4], z_im[4];
    int z_exp;
    int sigma_mant, sigma_exp;
} mqr_mmse_in_t;

/* gram stage of one RE: heff, exact sums with the noise on the diagonal, their exponents EG
   and EX, and a bit per layer whose diagonal was 0 before the noise */
typedef struct {
    int32_t heff_re[MQR_MODEL_ANTENNAS][4], heff_im[MQR_MODEL_ANTENNAS][4];
    int64_t g_diag[4], g_off_re[6], g_off_im[6], z_re[4], z_im[4];
    int ge, xe;
    int void_layers;
} mqr_mmse_gram_t;

int mqr_model_mmse_off_index(int i, int j);
int mqr_model_mmse_codebook_index(int scheme, int ports, int layers, int pmi);
void mqr_model_mmse_precoder(int scheme, int ports, int layers, int pmi, int index, int32_t *p_re,
                             int32_t *p_im);
void mqr_model_mmse_normalize(int layers, const int64_t *g_diag, const int64_t *g_off_re,
                              const int64_t *g_off_im, int ge, const int64_t *z_re,
                              const int64_t *z_im, int xe, uint32_t noise, mqr_mmse_in_t *out);
void mqr_model_mmse_void_words(int void_layers, mqr_mmse_in_t *in);
void mqr_model_mmse_solve(const mqr_mmse_in_t *in, int32_t *x_re, int32_t *x_im, uint32_t *sinr);
void mqr_model_mmse_gram(const mqr_eq_beat_t *beat, int num_antennas, int layers,
                         const int32_t *p_re, const int32_t *p_im, mqr_mmse_gram_t *out);

/* double precision: the precoder, which the 19-bit table is rounded from, and the self-test's mmse */
void mqr_model_mmse_ref_precoder(int scheme, int ports, int layers, int pmi, int index, double *w_re,
                                 double *w_im);
int mqr_model_mmse_ref(int num_antennas, int ports, int layers, const double *h_re,
                       const double *h_im, const double *w_re, const double *w_im,
                       const double *y_re, const double *y_im, double sigma2, double *x_re,
                       double *x_im, double *sinr);

/* soft demapper */
int mqr_model_mod_bits(int mod);
int mqr_model_num_layers(int scheme, int layers_field);
int mqr_model_layer_mod(int num_layers, int mod0, int mod1, int layer);
int mqr_model_level(int q, const int *c);
int mqr_model_demap_layer(int mod, int x_i, int x_q, int sinr, int llr_scale, int8_t *llr);

/* pss searcher */
typedef struct {
    int root;
    unsigned int time;
    int fhyp;
    unsigned int metric;
} mqr_pss_cand_t;

void mqr_model_pss_replica(int root, int fhyp, int *taps_i, int *taps_q);
void mqr_pss_corr(const unsigned int window[128], int root, int fhyp, int *corr_i, int *corr_q);
/* returns -1 when the samples end before the search does */
int mqr_pss_search(int num_antennas, int num_instants, const unsigned int *samples,
                   const unsigned int *times, int start_instant, int halfframes, int thresh,
                   mqr_pss_cand_t cand[8]);

/* sss detector */
typedef struct {
    int found;
    int cell_id;
    unsigned int frame_time;
    int cp_ext;
    unsigned int metric;
} mqr_sss_result_t;

void mqr_model_sss_sequence(int group, int nid2, int subframe5, int *d);
/* fine frequency estimate e in eighths of a subcarrier; window[a * 128 + m] is the
   derotated pss sample m of antenna a, I in bits 15:0 and Q in 31:16 */
int mqr_model_sss_freq_est(int num_antennas, int root, const unsigned int *window);
/* found is -1 when the samples end before the last capture */
/* halfframes is the search's half-frame count as sampled at its start */
void mqr_sss_detect(int num_antennas, int tdd, int halfframes, int num_instants, const unsigned int *samples,
                    const unsigned int *times, int start_instant, int num_cands,
                    const mqr_pss_cand_t *cands, mqr_sss_result_t *result);

/* candidate k of the last detection, for failure messages */
int mqr_model_sss_trace(int k, unsigned int *words);

/* exact computation: the receiver's algorithms in double precision, 20 MHz and normal CP */
#define MQR_EXACT_FFT 2048
#define MQR_EXACT_NRB 100
#define MQR_EXACT_SC 1200
#define MQR_EXACT_SYMBOLS 14

/* one subframe: REs after ramp removal and least-squares estimates (root two times the channel) */
typedef struct {
    int cell_id, sf, nsym, ports, scheme, layers, pmi, pa, pb, antennas;
    double re[MQR_EXACT_SYMBOLS][MQR_MODEL_ANTENNAS][MQR_EXACT_SC][2];
    double h[MQR_EXACT_SYMBOLS][MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][MQR_MODEL_CRS_MAX][2];
} mqr_exact_t;

mqr_exact_t *mqr_exact_new(void);
void mqr_exact_free(mqr_exact_t *e);
double mqr_exact_angle(uint32_t phase);
/* y = x·e^(-j·angle) */
void mqr_exact_rotate(double angle, const double *x, double *y);
int mqr_exact_bin(int sc);
/* in place, X[k] = sum x[p] e^(-j2πpk/N) */
void mqr_exact_dft(double (*x)[2]);
void mqr_exact_ramp(mqr_exact_t *e, int sym, int rx, const double (*bins)[2], int adv);
/* window: the N derotated samples of the symbol's window, adv from its tag */
void mqr_exact_symbol(mqr_exact_t *e, int sym, int rx, const double (*window)[2], int adv);
void mqr_exact_estimate(mqr_exact_t *e, int sym);
double mqr_exact_amplitude(int pa, int pb, int ports, int scheme, int sym);
void mqr_exact_channel(const mqr_exact_t *e, int sym, int sc, double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2]);
void mqr_exact_re(const mqr_exact_t *e, int sym, int sc, double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                  double y[MQR_MODEL_ANTENNAS][2]);
void mqr_exact_mrc(int antennas, const double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                   const double y[MQR_MODEL_ANTENNAS][2], double *x);
void mqr_exact_pair(int antennas, const double h0[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                    const double y0[MQR_MODEL_ANTENNAS][2], const double h1[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                    const double y1[MQR_MODEL_ANTENNAS][2], int port_a, int port_b, double *x0, double *x1);
/* w is the transmitter's precoder of the RE; the function applies its √ports */
void mqr_exact_spatial(int antennas, int ports, int layers, const double h[MQR_MODEL_ANTENNAS][MQR_MODEL_PORTS][2],
                       const double y[MQR_MODEL_ANTENNAS][2], const double w_re[4][4], const double w_im[4][4],
                       double x[MQR_MODEL_LAYERS][2]);
int mqr_exact_is_spatial(int scheme);
void mqr_exact_pair_ports(int ports, int index, int *port_a, int *port_b);
/* every layer of the RE of group index; an SFBC pair also needs its second RE (sym1, sc1)
   and gives the first RE's point in x[0] and the second's in x[1] */
void mqr_exact_point(const mqr_exact_t *e, int index, int sym, int sc, int sym1, int sc1, const double w_re[4][4],
                     const double w_im[4][4], double x[MQR_MODEL_LAYERS][2]);

#ifdef __cplusplus
}
#endif

#endif
