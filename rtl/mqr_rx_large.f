+incdir+.
mqr_crs_accum.v
mqr_crs_combine.v
mqr_crs_est.v
mqr_crs_gold.v
mqr_crs_gold_jump.v
mqr_crs_ls.v
mqr_crs_mult.v
mqr_crs_pass.v
mqr_crs_prev.v
mqr_crs_stats.v
mqr_crs_store.v
mqr_ctrl.v
mqr_ctrl_axil.v
mqr_ctrl_carrier.v
mqr_ctrl_desc_check.v
mqr_ctrl_queue.v
mqr_ctrl_regs.v
mqr_demapper.v
mqr_dm_dim.v
mqr_eq_mac.v
mqr_eq_pair.v
mqr_eq_recip.v
mqr_eq_recip_rom.v
mqr_eq_scale.v
mqr_eq_precode_rom.v
mqr_eq_precode.v
mqr_eq_gram_term.v
mqr_eq_gram.v
mqr_eq_solve_delay.v
mqr_eq_solve_add.v
mqr_eq_solve_mul.v
mqr_eq_solve_taps.v
mqr_eq_solve_dot.v
mqr_eq_solve_norm.v
mqr_eq_solve_pivot.v
mqr_eq_solve_col.v
mqr_eq_solve_vr.v
mqr_eq_solve_subst.v
mqr_eq_solve_scale.v
mqr_eq_solve.v
mqr_eq_beat_exp.v
mqr_eq_sfbc_seq.v
mqr_eq_mmse_seq.v
mqr_eq_order.v
mqr_equalizer.v
mqr_fe_datapath.v
mqr_fe_halfband.v
mqr_fe_search.v
mqr_fft.v
mqr_fft_bf.v
mqr_fft_buffer.v
mqr_fft_delay.v
mqr_fft_occupancy.v
mqr_fft_pipe.v
mqr_fft_sched.v
mqr_fft_tw.v
mqr_fft_twiddle_rom.v
mqr_fifo.v
mqr_frontend.v
mqr_interp.v
mqr_ip_align.v
mqr_ip_fetch.v
mqr_ip_locate.v
mqr_ip_mac.v
mqr_ip_port.v
mqr_ip_power_rom.v
mqr_ip_tap_rom.v
mqr_ip_taps.v
mqr_ip_weight_rom.v
mqr_ip_weights.v
mqr_llr_arbiter.v
mqr_pss_accum.v
mqr_pss_corr.v
mqr_pss_rank.v
mqr_pss_replica.v
mqr_pss_search.v
mqr_ram_2p.v
mqr_ram_sp.v
mqr_rb_bin_map.v
mqr_rb_est_guard.v
mqr_rb_lane_reader.v
mqr_rb_ramp.v
mqr_rb_ramp_table.v
mqr_rb_re_class.v
mqr_rb_re_count.v
mqr_rb_slot_store.v
mqr_re_buffer.v
mqr_rx.v
mqr_skid.v
mqr_sss_capture.v
mqr_sss_detect.v
mqr_sss_freq_est.v
mqr_sss_group_rom.v
mqr_sss_group_test.v
mqr_sss_pss_conj.v
mqr_sss_rotation.v
mqr_sss_transform.v
mqr_sss_twiddle.v
mqr_tracking.v
mqr_trk_cordic.v
mqr_trk_cpcorr.v
mqr_trk_loop.v
mqr_trk_rotator.v
mqr_trk_walker.v
mqr_rx_large.v
