`verilator_config

// the clock gate holds its enable in a latch by design
lint_off -rule LATCH -file "*rtl/hl_clock_gate.v"

// the decoder takes the whole codeword to keep one bus, but corrects from the syndrome and the data bits alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/hl_secded_dec.v" -match "*'code'*"
