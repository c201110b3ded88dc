# simulator and synthesis commands; the rest of the build names neither

# elaboration check: latches, combinational loops, undriven and multiply
# driven nets are refused; macro models are trusted and not judged
ELAB = gatesyn lint --rules chip --no-latches $(addprefix --ours ,$(wildcard dv/macros/fake*.v))

# run one SystemVerilog test: file list, C sources, top, seed, extra words
SIM_RUN = $(CURDIR)/tools/sim_run.sh

# synthesis of one top at the slow corner, RAM macros kept as black boxes:
# top, output folder, threads, then sources (.v or .f); modules that the
# sources leave out are read from rtl/
SYNTH = TMPDIR=/tmp gatesyn $(CURDIR)/tools/synth.tcl
