mqr_crs_taps_pkg.sv
mqr_crs_est_checker.sv
mqr_ctrl_carrier_checker.sv
mqr_ctrl_checker.sv
mqr_ctrl_queue_checker.sv
mqr_demapper_checker.sv
mqr_equalizer_checker.sv
mqr_eq_order_checker.sv
mqr_eq_solve_checker.sv
mqr_eq_solve_col_checker.sv
mqr_eq_solve_subst_checker.sv
mqr_fft_bf_checker.sv
mqr_fft_checker.sv
mqr_fft_delay_checker.sv
mqr_fft_tw_checker.sv
mqr_frontend_checker.sv
mqr_interp_checker.sv
mqr_llr_arbiter_checker.sv
mqr_llr_arbiter_flow_checker.sv
mqr_rb_lane_reader_flow_checker.sv
mqr_pss_search_checker.sv
mqr_re_buffer_checker.sv
mqr_rb_ramp_checker.sv
mqr_rb_est_guard_checker.sv
mqr_re_buffer_port_checker.sv
mqr_sss_detect_checker.sv
mqr_tracking_checker.sv
mqr_rx_checker.sv
