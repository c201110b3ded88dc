// included in the body of every module that calls the model, because an import
// is seen only in the scope that declares it; an include guard would hide the
// imports from the second such module of a build

import "DPI-C" function int mqr_dpi_fe_condition(
  input int x,
  input int fill,
  input int shift,
  input int gain,
  inout int acc,
  output int search
);
import "DPI-C" function int mqr_dpi_fe_halfband(input int w[11]);
import "DPI-C" function int mqr_dpi_fe_halfband_stages(input int rate);
import "DPI-C" function int mqr_dpi_fe_halfband_delay(input int rate);
import "DPI-C" function int mqr_dpi_fe_time_add(
  input int stamp,
  input int delta
);
import "DPI-C" function longint mqr_dpi_trk_rotate(
  input int phase,
  input longint word
);
import "DPI-C" function int mqr_dpi_trk_corr_sample(input longint word);
import "DPI-C" function int mqr_dpi_fft_sparse(
  input int nsize,
  input int occupancy,
  input longint in_words[2048],
  output int out_re[2048],
  output int out_im[2048]
);
import "DPI-C" function int mqr_dpi_fft_occupancy(
  input int ctx_words[5],
  input int tdd,
  input int cpext,
  input int sf,
  input int sym
);
import "DPI-C" function int mqr_dpi_fft_saturated();
import "DPI-C" function int mqr_dpi_rb_sc(
  input int nsize,
  input int nrb,
  input int k
);
import "DPI-C" function void mqr_dpi_rb_ramp_crs(
  input int nsize,
  input int adv,
  input int k,
  inout int re,
  inout int im
);
import "DPI-C" function int mqr_dpi_rb_ramp_data(
  input int nsize,
  input int adv,
  input int k,
  inout int re,
  inout int im
);
import "DPI-C" function int mqr_dpi_crs_port(
  input int cell_id,
  input int ports_code,
  input int cpext,
  input int sf,
  input int sym,
  input int sc
);
import "DPI-C" function int mqr_dpi_rb_is_data(
  input int ctx_words[5],
  input int cell_id,
  input int cpext,
  input int tdd,
  input int sym,
  input int sc
);
import "DPI-C" function int mqr_dpi_est_slot(
  input int port,
  input int ctx_number,
  input int cpext,
  input int sym
);
import "DPI-C" function int mqr_dpi_crs_group(
  input int ports_code,
  input int cpext,
  input int sym
);
import "DPI-C" function void mqr_dpi_crs_ls(
  input int cell_id,
  input int cpext,
  input int sf,
  input int sym,
  input int nrb,
  input int m,
  input int y_re,
  input int y_im,
  output int h_re,
  output int h_im
);
import "DPI-C" function void mqr_dpi_crs_clear(input int carrier);
import "DPI-C" function void mqr_dpi_crs_put(
  input int carrier,
  input int antenna,
  input int port,
  input int m,
  input int h_re,
  input int h_im,
  input int exp
);
import "DPI-C" function void mqr_dpi_crs_done(
  input int carrier,
  input int num_antennas,
  input int nrb,
  input int ports_code,
  input int group,
  input int sf,
  input int ctx,
  output int noise,
  output int freq_re,
  output int freq_im,
  output int time_re,
  output int time_im,
  output int rsrp,
  output int rssi
);
import "DPI-C" function int mqr_dpi_interp_taps(
  input int group,
  input int cpext,
  input int nsym,
  input int ctx_number,
  input int sym,
  output int tap_sym,
  output int tap_slot,
  output int b0,
  output int b1
);
import "DPI-C" function void mqr_dpi_interp_recent(
  input int num_antennas,
  input int sc,
  input int sym,
  input int cpext,
  input int cell_id,
  input int bw,
  input int nsym,
  input int ctx_number,
  input int ports_code,
  input int scheme,
  input int pa,
  input int pb,
  input int exp[32],
  input int h0_re[32],
  input int h0_im[32],
  input int h1_re[32],
  input int h1_im[32],
  output int out_re[16],
  output int out_im[16],
  output int out_exp[4]
);
import "DPI-C" function int mqr_dpi_interp_m(
  input int port,
  input int cell_id,
  input int cpext,
  input int tap_sym,
  input int bw,
  input int sc
);
import "DPI-C" function void mqr_dpi_interp(
  input int num_antennas,
  input int sc,
  input int sym,
  input int cpext,
  input int cell_id,
  input int bw,
  input int nsym,
  input int ctx_number,
  input int ports_code,
  input int scheme,
  input int pa,
  input int pb,
  input int exp[32],
  input int h0_re[32],
  input int h0_im[32],
  input int h1_re[32],
  input int h1_im[32],
  output int out_re[16],
  output int out_im[16],
  output int out_exp[4]
);
import "DPI-C" function int mqr_dpi_eq_mode(
  input int scheme,
  input int ports_code
);
import "DPI-C" function void mqr_dpi_eq_mrc(
  input int num_antennas,
  input int beat_words[49],
  output int x_re,
  output int x_im,
  output int sinr
);
import "DPI-C" function void mqr_dpi_eq_pair(
  input int num_antennas,
  input int port_a,
  input int port_b,
  input int beat0_words[49],
  input int beat1_words[49],
  output int x0_re,
  output int x0_im,
  output int x1_re,
  output int x1_im,
  output int sinr
);
import "DPI-C" function void mqr_dpi_eq_spatial(
  input int num_antennas,
  input int scheme,
  input int ports_code,
  input int layers_field,
  input int pmi,
  input int index,
  input int beat_words[49],
  output int x_re[4],
  output int x_im[4],
  output int sinr[4]
);
import "DPI-C" function int mqr_dpi_num_layers(
  input int scheme,
  input int layers_field
);
import "DPI-C" function int mqr_dpi_layer_mod(
  input int num_layers,
  input int mod0,
  input int mod1,
  input int layer
);
import "DPI-C" function int mqr_dpi_demap(
  input int mod,
  input int x_i,
  input int x_q,
  input int sinr,
  input int llr_scale,
  output longint word
);
