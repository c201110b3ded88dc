# simulator and synthesis commands; the rest of the build names neither

# elaboration check: latches, combinational loops, undriven and multiply
# driven nets are refused; macro models are trusted and not judged
ELAB = gatesyn lint --rules chip --no-latches $(addprefix --ours ,$(wildcard dv/macros/fake*.v))

# run one SystemVerilog test: file list, C sources, top, seed, extra words
SIM_RUN = $(CURDIR)/tools/sim_run.sh

# the C sources of the runs are built once for the whole build folder, the
# mutants' copies included; sim_run.sh keys each library by its text
export SIM_DPI_DIR ?= $(abspath $(BUILD_DIR))/dpi

# synthesis of one top at the slow corner, RAM macros kept as black boxes:
# top, output folder, threads, then sources (.v or .f); modules that the
# sources leave out are read from rtl/
SYNTH = TMPDIR=/tmp gatesyn $(CURDIR)/tools/synth.tcl

# layout of the small build unit by unit (syn/pnr_units.txt): synthesis,
# laypnr under the stock flow, eqcheck of each routed netlist, then the table
# of tools/pnr_report.py; output folder, then units (all if none)
PNR = PNR_JOBS=2 PNR_CORES=4 $(CURDIR)/tools/pnr.sh

# the synthesized small build in the simulator from X: the reset bench, or
# one top-level test (name, seed, cycle budget)
GL_SYNTH = $(SYNTH) mqr_rx_small
GL_SIM = $(CURDIR)/tools/gl_sim.sh
