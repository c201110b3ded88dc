`verilator_config

// line and branch points of the design only: the testbench and the checkers
// are .sv files, and the RTL is all .v
coverage_off -file "*.sv"
coverage_off -file "*.svh"
