-I../../rtl
-I../model
../checkers/mqr_crs_taps_pkg.sv
tb_crs_taps.sv
