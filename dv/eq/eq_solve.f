../../rtl/mqr_fifo.v
../../rtl/mqr_eq_recip_rom.v
../../rtl/mqr_eq_recip.v
../../rtl/mqr_eq_solve_delay.v
../../rtl/mqr_eq_solve_add.v
../../rtl/mqr_eq_solve_mul.v
../../rtl/mqr_eq_solve_taps.v
../../rtl/mqr_eq_solve_dot.v
../../rtl/mqr_eq_solve_norm.v
../../rtl/mqr_eq_solve_pivot.v
../../rtl/mqr_eq_solve_col.v
../../rtl/mqr_eq_solve_vr.v
../../rtl/mqr_eq_solve_subst.v
../../rtl/mqr_eq_solve_scale.v
../../rtl/mqr_eq_solve.v
../checkers/mqr_eq_solve_checker.sv
../checkers/mqr_eq_solve_col_checker.sv
../checkers/mqr_eq_solve_subst_checker.sv
