-I../../rtl
-F ../eq/equalizer.f
tb_eq_rate.sv
