-I../../rtl
-I../tb
-I../model
-F ../macros/macros.f
../../rtl/mqr_ram_sp.v
../../rtl/mqr_ram_2p.v
../../rtl/mqr_pss_replica.v
../../rtl/mqr_trk_cordic.v
../../rtl/mqr_sss_rotation.v
../../rtl/mqr_sss_capture.v
../../rtl/mqr_sss_twiddle.v
../../rtl/mqr_sss_pss_conj.v
../../rtl/mqr_sss_freq_est.v
../../rtl/mqr_sss_transform.v
../../rtl/mqr_sss_group_rom.v
../../rtl/mqr_sss_group_test.v
../../rtl/mqr_sss_detect.v
../tb/mqr_monitors.sv
../checkers/mqr_sss_detect_checker.sv
tb_sss.sv
