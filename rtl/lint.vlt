`verilator_config

// the symbol tag, the context table and the stream beats pass whole through
// every unit, and each unit reads only the fields it needs; products are
// rounded by dropping their low bits
lint_off -rule UNUSEDSIGNAL
lint_off -rule UNUSEDPARAM
