-I../../rtl
-F eq_solve.f
tb_eq_solve.sv
