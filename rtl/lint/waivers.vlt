`verilator_config

// the random fill of the RAM models is built from whole 32-bit words and only the low Width bits are kept
lint_off -rule UNUSEDSIGNAL -file "*rtl/btm_ram_*.sv" -match "*'fill'*"
