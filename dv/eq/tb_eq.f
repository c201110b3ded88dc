-I../../rtl
-I../model
-F equalizer.f
tb_eq.sv
