-I../../rtl
../../rtl/mqr_skid.v
../../rtl/mqr_fifo.v
../../rtl/mqr_ip_align.v
../../rtl/mqr_ip_fetch.v
../../rtl/mqr_ip_locate.v
../../rtl/mqr_ip_mac.v
../../rtl/mqr_ip_port.v
../../rtl/mqr_ip_power_rom.v
../../rtl/mqr_ip_tap_rom.v
../../rtl/mqr_ip_taps.v
../../rtl/mqr_ip_weight_rom.v
../../rtl/mqr_ip_weights.v
../../rtl/mqr_interp.v
../checkers/mqr_crs_taps_pkg.sv
../checkers/mqr_interp_checker.sv
tb_interp.sv
