-I../../rtl
../macros/fakeram7_128x64.v
../macros/fakeram7_2048x39.v
../macros/fakeram7_256x32.v
../macros/fakeregfile_128x64.v
../macros/fakeregfile_32x46.v
../macros/fakeram_256x128.v
../../rtl/mqr_ram_sp.v
../../rtl/mqr_ram_2p.v
../../rtl/mqr_fifo.v
../../rtl/mqr_skid.v
../../rtl/mqr_fft_twiddle_rom.v
../../rtl/mqr_fft_delay.v
../../rtl/mqr_fft_bf.v
../../rtl/mqr_fft_tw.v
../../rtl/mqr_fft_pipe.v
../../rtl/mqr_fft_occupancy.v
../../rtl/mqr_fft_buffer.v
../../rtl/mqr_fft_sched.v
../../rtl/mqr_fft.v
../checkers/mqr_fft_checker.sv
../checkers/mqr_fft_bf_checker.sv
../checkers/mqr_fft_delay_checker.sv
../checkers/mqr_fft_tw_checker.sv
tb_fft.sv
