#include <string.h>

#include "mqr_model.h"

/* the simulators may build this file as c++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CARRIERS 2

typedef struct {
    mqr_crs_symbol_t current;
    mqr_crs_symbol_t previous;
    int previous_valid;
    int previous_sf;
    int previous_ctx;
} crs_state_t;

static crs_state_t crs_state[CARRIERS];

int mqr_dpi_fe_condition(int x, int fill, int shift, int gain, int *acc, int *search)
{
    int32_t a = *acc;
    int out = mqr_model_fe_condition(x, fill, shift, gain, &a, search);

    *acc = a;
    return out;
}

int mqr_dpi_fe_halfband(const int *w)
{
    return mqr_model_fe_halfband(w);
}

int mqr_dpi_fe_halfband_stages(int rate)
{
    return mqr_model_fe_halfband_stages(rate);
}

int mqr_dpi_fe_halfband_delay(int rate)
{
    return mqr_model_fe_halfband_delay(rate);
}

int mqr_dpi_fe_time_add(int stamp, int delta)
{
    return (int)mqr_model_fe_time_add((uint32_t)stamp, delta);
}

long long mqr_dpi_trk_rotate(int phase, long long word)
{
    int yi, yq;

    mqr_model_trk_rotate((uint32_t)phase, mqr_model_cond_i((uint64_t)word), mqr_model_cond_q((uint64_t)word), &yi,
                         &yq);
    return (long long)mqr_model_cond_pack(yi, yq);
}

int mqr_dpi_trk_corr_sample(long long word)
{
    return (int)mqr_model_trk_corr_sample((uint64_t)word);
}

void mqr_dpi_trk_corr(long long *sum_re, long long *sum_im, int y, int s)
{
    int64_t re = *sum_re, im = *sum_im;

    mqr_model_trk_corr(&re, &im, (uint32_t)y, (uint32_t)s);
    *sum_re = re;
    *sum_im = im;
}

int mqr_dpi_trk_acq_angle(long long sum_re, long long sum_im)
{
    return mqr_model_trk_acq_angle(sum_re, sum_im);
}

int mqr_dpi_trk_cfo(int alpha)
{
    return mqr_model_trk_cfo(alpha);
}

int mqr_dpi_trk_loop(long long freq, long long time, int cpext, int sym, int nsize, int slip, int gains,
                     int *rf, int *cf, int *rt, int *tm, int *ref, int *have_ref, int *alpha, int *beta, int *ef,
                     int *et, int *e)
{
    mqr_trk_loop_t loop;
    int moved;

    loop.rf = *rf;
    loop.cf = *cf;
    loop.rt = *rt;
    loop.tm = *tm;
    loop.ref = *ref;
    loop.have_ref = *have_ref;
    *alpha = mqr_model_trk_stat_angle((uint64_t)freq);
    *beta = mqr_model_trk_stat_angle((uint64_t)time);
    *ef = mqr_model_trk_freq_error(*alpha, cpext, sym);
    *et = mqr_model_trk_time_error(*beta, nsize);
    moved = mqr_model_trk_loop_update(&loop, *ef, *et, slip, gains);
    *rf = loop.rf;
    *cf = loop.cf;
    *rt = loop.rt;
    *tm = loop.tm;
    *ref = loop.ref;
    *have_ref = loop.have_ref;
    *e = loop.e;
    return moved;
}

int mqr_dpi_trk_stat_taken(int corrected, int fill_windows, int sym)
{
    return mqr_model_trk_stat_taken(corrected, (uint32_t)fill_windows, sym);
}

int mqr_dpi_trk_freq_word(int freq_init, int cfo, int cf)
{
    return mqr_model_trk_freq_word(freq_init, cfo, cf);
}

int mqr_dpi_fft_sparse(int nsize, int occupancy, const long long *in, int *out_re, int *out_im)
{
    return mqr_model_fft_sparse(nsize, occupancy, (const uint64_t *)in, (int32_t *)out_re,
                                (int32_t *)out_im);
}

/* the rb count is formed here from the bitmap, not taken from the control unit */
int mqr_dpi_fft_occupancy(const int *ctx_words, int tdd, int cpext, int sf, int sym)
{
    mqr_ctx_t ctx;

    mqr_model_ctx_unpack((const uint32_t *)ctx_words, &ctx);
    return mqr_model_fft_occupancy(ctx.bw, ctx.ports, ctx.cfi, mqr_model_fft_rb_count(ctx.rb), tdd,
                                   cpext, sf, sym);
}

int mqr_dpi_fft_saturated(void)
{
    return mqr_model_fft_saturated;
}

int mqr_dpi_rb_sc(int nsize, int nrb, int k)
{
    return mqr_model_rb_sc(nsize, nrb, k);
}

void mqr_dpi_rb_ramp_crs(int nsize, int adv, int k, int *re, int *im)
{
    int32_t x = *re, y = *im;

    mqr_model_rb_ramp_crs(nsize, adv, k, &x, &y);
    *re = x;
    *im = y;
}

int mqr_dpi_rb_ramp_data(int nsize, int adv, int k, int *re, int *im)
{
    int32_t x = *re, y = *im;
    int shift = mqr_model_rb_ramp_data(nsize, adv, k, &x, &y);

    *re = x;
    *im = y;
    return shift;
}

int mqr_dpi_crs_port(int cell_id, int ports_code, int cpext, int sf, int sym, int sc)
{
    return mqr_model_crs_port(cell_id, ports_code, cpext, sf, sym, sc);
}

int mqr_dpi_rb_is_data(const int *ctx_words, int cell_id, int cpext, int tdd, int sym, int sc)
{
    mqr_ctx_t ctx;

    mqr_model_ctx_unpack((const uint32_t *)ctx_words, &ctx);
    return mqr_model_rb_is_data(&ctx, cell_id, cpext, tdd, sym, sc);
}

int mqr_dpi_est_slot(int port, int ctx_number, int cpext, int sym)
{
    return mqr_model_est_slot(port, ctx_number, cpext, sym);
}

int mqr_dpi_crs_group(int ports_code, int cpext, int sym)
{
    return mqr_model_crs_group(ports_code, cpext, sym);
}

void mqr_dpi_crs_ls(int cell_id, int cpext, int sf, int sym, int nrb, int m, int y_re, int y_im,
                    int *h_re, int *h_im)
{
    int32_t hr, hi;

    mqr_model_crs_ls(cell_id, cpext, sf, sym, nrb, m, y_re, y_im, &hr, &hi);
    *h_re = hr;
    *h_im = hi;
}

void mqr_dpi_crs_clear(int carrier)
{
    memset(&crs_state[carrier & 1], 0, sizeof crs_state[0]);
}

/* h_re and h_im are 24-bit estimates, exp the exponent of the estimate word */
void mqr_dpi_crs_put(int carrier, int antenna, int port, int m, int h_re, int h_im, int exp)
{
    mqr_crs_symbol_t *symbol = &crs_state[carrier & 1].current;

    if (antenna < 0 || antenna >= MQR_MODEL_ANTENNAS || port < 0 || port >= MQR_MODEL_PORTS ||
        m < 0 || m >= MQR_MODEL_CRS_MAX)
        return;
    symbol->h_re[antenna][port][m] = h_re;
    symbol->h_im[antenna][port][m] = h_im;
    symbol->exp[antenna] = exp;
}

void mqr_dpi_crs_done(int carrier, int num_antennas, int nrb, int ports_code, int group, int sf,
                      int ctx, int *noise, int *freq_re, int *freq_im, int *time_re, int *time_im,
                      int *rsrp, int *rssi)
{
    crs_state_t *state = &crs_state[carrier & 1];
    mqr_crs_symbol_t *symbol = &state->current;
    int32_t fr = 0, fi = 0, tr = 0, ti = 0;
    uint32_t power_r = 0, power_i = 0;
    int has_previous = state->previous_valid && state->previous_sf == sf && state->previous_ctx == ctx;

    symbol->nrb = nrb;
    symbol->ports_code = ports_code;
    symbol->group = group;
    *noise = (int)mqr_model_crs_noise_word(symbol, num_antennas);
    if (group == 0) {
        mqr_model_crs_stats(symbol, has_previous ? &state->previous : NULL, num_antennas, &fr, &fi,
                            &tr, &ti);
        mqr_model_crs_power(symbol, num_antennas, &power_r, &power_i);
        state->previous = *symbol;
        state->previous_valid = 1;
        state->previous_sf = sf;
        state->previous_ctx = ctx;
    }
    *freq_re = fr;
    *freq_im = fi;
    *time_re = tr;
    *time_im = ti;
    *rsrp = (int)power_r;
    *rssi = (int)power_i;
    memset(symbol, 0, sizeof *symbol);
}

/* tap t of the group in bits 8t+7:8t of sym and slot, its weight in b[t]; returns the tap count */
int mqr_dpi_interp_taps(int group, int cpext, int nsym, int ctx_number, int sym, int *tap_sym, int *tap_slot,
                        int *b0, int *b1)
{
    mqr_interp_taps_t taps;
    int count = mqr_model_interp_taps(group, cpext, nsym, ctx_number, sym, MQR_INTERP_EXTRAPOLATE, &taps);

    *tap_sym = taps.sym[0] | (taps.sym[1] << 8);
    *tap_slot = taps.slot[0] | (taps.slot[1] << 8);
    *b0 = taps.b[0];
    *b1 = taps.b[1];
    return count;
}

/* lower crs index of the bracket of a port's tap, from the tap's crs symbol */
int mqr_dpi_interp_m(int port, int cell_id, int cpext, int tap_sym, int bw, int sc)
{
    int m, t, d;

    mqr_model_interp_bracket(mqr_model_nrb(bw), mqr_model_interp_k0(port, cell_id, cpext, tap_sym), sc,
                             &m, &t, &d);
    return m;
}

/* per (antenna, port, tap) arrays are indexed antenna * 8 + port * 2 + tap, and the
   per (antenna, port) outputs antenna * 4 + port */
void mqr_dpi_interp(int num_antennas, int sc, int sym, int cpext, int cell_id, int bw, int nsym,
                    int ctx_number, int ports_code, int scheme, int pa, int pb, const int *exp,
                    const int *h0_re, const int *h0_im, const int *h1_re, const int *h1_im, int *out_re,
                    int *out_im, int *out_exp)
{
    mqr_interp_in_t in;
    mqr_interp_out_t out;
    int a, p, t;

    memset(&in, 0, sizeof in);
    in.sc = sc;
    in.sym = sym;
    in.cpext = cpext;
    in.cell_id = cell_id;
    in.bw = bw;
    in.ports_code = ports_code;
    in.scheme = scheme;
    in.pa = pa;
    in.pb = pb;
    for (p = 0; p < MQR_MODEL_PORTS; p++)
        mqr_model_interp_taps(p / 2, cpext, nsym, ctx_number, sym, MQR_INTERP_EXTRAPOLATE, &in.taps[p]);
    for (a = 0; a < MQR_MODEL_ANTENNAS; a++)
        for (p = 0; p < MQR_MODEL_PORTS; p++)
            for (t = 0; t < 2; t++) {
                int i = a * 8 + p * 2 + t;

                in.exp[a][p][t] = exp[i];
                in.h0_re[a][p][t] = h0_re[i];
                in.h0_im[a][p][t] = h0_im[i];
                in.h1_re[a][p][t] = h1_re[i];
                in.h1_im[a][p][t] = h1_im[i];
            }
    mqr_model_interp(&in, num_antennas, &out);
    for (a = 0; a < MQR_MODEL_ANTENNAS; a++) {
        out_exp[a] = a < num_antennas ? out.h_exp[a] : 0;
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            out_re[a * 4 + p] = a < num_antennas ? out.h_re[a][p] : 0;
            out_im[a * 4 + p] = a < num_antennas ? out.h_im[a][p] : 0;
        }
    }
}

/* the same inputs with one tap per port, the most recent crs symbol of its group at or before sym */
void mqr_dpi_interp_recent(int num_antennas, int sc, int sym, int cpext, int cell_id, int bw, int nsym,
                           int ctx_number, int ports_code, int scheme, int pa, int pb, const int *exp,
                           const int *h0_re, const int *h0_im, const int *h1_re, const int *h1_im,
                           int *out_re, int *out_im, int *out_exp)
{
    mqr_interp_in_t in;
    mqr_interp_out_t out;
    int a, p;

    memset(&in, 0, sizeof in);
    in.sc = sc;
    in.sym = sym;
    in.cpext = cpext;
    in.cell_id = cell_id;
    in.bw = bw;
    in.ports_code = ports_code;
    in.scheme = scheme;
    in.pa = pa;
    in.pb = pb;
    for (p = 0; p < MQR_MODEL_PORTS; p++) {
        mqr_interp_taps_t taps;
        int recent;

        mqr_model_interp_taps(p / 2, cpext, nsym, ctx_number, sym, MQR_INTERP_EXTRAPOLATE, &taps);
        recent = taps.count == 2 && taps.sym[1] <= sym;
        in.taps[p].count = 1;
        in.taps[p].sym[0] = taps.sym[recent];
        in.taps[p].b[0] = MQR_INTERP_ONE;
        for (a = 0; a < MQR_MODEL_ANTENNAS; a++) {
            int i = a * 8 + p * 2 + recent;

            in.exp[a][p][0] = exp[i];
            in.h0_re[a][p][0] = h0_re[i];
            in.h0_im[a][p][0] = h0_im[i];
            in.h1_re[a][p][0] = h1_re[i];
            in.h1_im[a][p][0] = h1_im[i];
        }
    }
    mqr_model_interp(&in, num_antennas, &out);
    for (a = 0; a < MQR_MODEL_ANTENNAS; a++) {
        out_exp[a] = a < num_antennas ? out.h_exp[a] : 0;
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            out_re[a * 4 + p] = a < num_antennas ? out.h_re[a][p] : 0;
            out_im[a * 4 + p] = a < num_antennas ? out.h_im[a][p] : 0;
        }
    }
}

int mqr_dpi_eq_mode(int scheme, int ports_code)
{
    return mqr_model_eq_mode(scheme, ports_code);
}

/* beat words: y_re[4], y_im[4], y_exp[4], h_re[16], h_im[16], h_exp[4], noise */
static void unpack_beat(const int *words, mqr_eq_beat_t *beat)
{
    int a, p;

    for (a = 0; a < MQR_MODEL_ANTENNAS; a++) {
        beat->y_re[a] = words[a];
        beat->y_im[a] = words[4 + a];
        beat->y_exp[a] = words[8 + a];
        beat->h_exp[a] = words[44 + a];
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            beat->h_re[a][p] = words[12 + a * 4 + p];
            beat->h_im[a][p] = words[28 + a * 4 + p];
        }
    }
    beat->noise = (uint32_t)words[48] & 0xffff;
}

void mqr_dpi_eq_mrc(int num_antennas, const int *beat_words, int *x_re, int *x_im, int *sinr)
{
    mqr_eq_beat_t beat;
    int32_t x[2];
    uint32_t s;

    unpack_beat(beat_words, &beat);
    mqr_model_eq_mrc(&beat, num_antennas, x, &s);
    *x_re = x[0];
    *x_im = x[1];
    *sinr = (int)s;
}

void mqr_dpi_eq_pair(int num_antennas, int port_a, int port_b, const int *beat0_words,
                     const int *beat1_words, int *x0_re, int *x0_im, int *x1_re, int *x1_im,
                     int *sinr)
{
    mqr_eq_beat_t beat0, beat1;
    int32_t x0[2], x1[2];
    uint32_t s;

    unpack_beat(beat0_words, &beat0);
    unpack_beat(beat1_words, &beat1);
    mqr_model_eq_pair(&beat0, &beat1, num_antennas, port_a, port_b, x0, x1, &s);
    *x0_re = x0[0];
    *x0_im = x0[1];
    *x1_re = x1[0];
    *x1_im = x1[1];
    *sinr = (int)s;
}

void mqr_dpi_eq_spatial(int num_antennas, int scheme, int ports_code, int layers_field, int pmi,
                        int index, const int *beat_words, int *x_re, int *x_im, int *sinr)
{
    mqr_eq_beat_t beat;
    int32_t xr[MQR_MODEL_LAYERS], xi[MQR_MODEL_LAYERS];
    uint32_t s[MQR_MODEL_LAYERS];
    int l;

    unpack_beat(beat_words, &beat);
    mqr_model_eq_spatial(&beat, num_antennas, scheme, ports_code, layers_field, pmi, index, xr, xi,
                         s);
    for (l = 0; l < MQR_MODEL_LAYERS; l++) {
        x_re[l] = xr[l];
        x_im[l] = xi[l];
        sinr[l] = (int)s[l];
    }
}

/* solver words as on its ports: a_off, z and x hold I then Q of each entry */
void mqr_dpi_mmse_solve(int layers_field, const int *a_diag, const int *a_off, int a_exp,
                        const int *z, int z_exp, int sigma_mant, int sigma_exp, int *x, int *sinr)
{
    mqr_mmse_in_t in;
    int32_t xr[MQR_MODEL_LAYERS], xi[MQR_MODEL_LAYERS];
    uint32_t s[MQR_MODEL_LAYERS];
    int i;

    in.layers = (layers_field & 3) + 1;
    for (i = 0; i < 4; i++) {
        in.a_diag[i] = a_diag[i];
        in.z_re[i] = z[2 * i];
        in.z_im[i] = z[2 * i + 1];
    }
    for (i = 0; i < 6; i++) {
        in.a_off_re[i] = a_off[2 * i];
        in.a_off_im[i] = a_off[2 * i + 1];
    }
    in.a_exp = a_exp;
    in.z_exp = z_exp;
    in.sigma_mant = sigma_mant & 0x3ff;
    in.sigma_exp = sigma_exp;
    mqr_model_mmse_solve(&in, xr, xi, s);
    for (i = 0; i < MQR_MODEL_LAYERS; i++) {
        x[2 * i] = xr[i];
        x[2 * i + 1] = xi[i];
        sinr[i] = (int)s[i];
    }
}

int mqr_dpi_num_layers(int scheme, int layers_field)
{
    return mqr_model_num_layers(scheme, layers_field);
}

int mqr_dpi_layer_mod(int num_layers, int mod0, int mod1, int layer)
{
    return mqr_model_layer_mod(num_layers, mod0, mod1, layer);
}

int mqr_dpi_demap(int mod, int x_i, int x_q, int sinr, int llr_scale, long long *word)
{
    int8_t llr[8];
    int qm = mqr_model_demap_layer(mod, x_i, x_q, sinr, llr_scale, llr);
    uint64_t w = 0;
    int i;

    for (i = 0; i < 8; i++)
        w |= (uint64_t)(uint8_t)llr[i] << (8 * i);
    *word = (long long)w;
    return qm;
}

#ifdef __cplusplus
}
#endif
