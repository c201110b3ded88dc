-I../../rtl
../../rtl/mqr_ram_sp.v
../../rtl/mqr_fifo.v
../../dv/macros/fakeram7_2048x39.v
../../dv/macros/fakeram7_256x32.v
../../dv/macros/fakeram7_128x64.v
../../rtl/mqr_pss_replica.v
../../rtl/mqr_pss_corr.v
../../rtl/mqr_pss_accum.v
../../rtl/mqr_pss_rank.v
../../rtl/mqr_pss_search.v
../../dv/checkers/mqr_pss_search_checker.sv
../../dv/pss/tb_pss.sv
