-F eq_solve.f
../../rtl/mqr_eq_mac.v
../../rtl/mqr_eq_pair.v
../../rtl/mqr_eq_scale.v
../../rtl/mqr_eq_precode_rom.v
../../rtl/mqr_eq_precode.v
../../rtl/mqr_eq_gram_term.v
../../rtl/mqr_eq_gram.v
../../rtl/mqr_eq_beat_exp.v
../../rtl/mqr_eq_sfbc_seq.v
../../rtl/mqr_eq_mmse_seq.v
../../rtl/mqr_eq_order.v
../../rtl/mqr_equalizer.v
../checkers/mqr_eq_order_checker.sv
../checkers/mqr_equalizer_checker.sv
