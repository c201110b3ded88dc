-I../../rtl
-I../model
../../rtl/mqr_ram_sp.v
-F ../macros/macros.f
../../rtl/mqr_fifo.v
../../rtl/mqr_crs_gold_jump.v
../../rtl/mqr_crs_gold.v
../../rtl/mqr_crs_ls.v
../../rtl/mqr_crs_mult.v
../../rtl/mqr_crs_accum.v
../../rtl/mqr_crs_prev.v
../../rtl/mqr_crs_pass.v
../../rtl/mqr_crs_combine.v
../../rtl/mqr_crs_stats.v
../../rtl/mqr_crs_store.v
../../rtl/mqr_crs_est.v
../checkers/mqr_crs_taps_pkg.sv
../checkers/mqr_crs_est_checker.sv
tb_crs.sv
