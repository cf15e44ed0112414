`verilator_config

// the random fill of the RAM models is built from whole 32-bit words and only the low Width bits are kept
lint_off -rule UNUSEDSIGNAL -file "*rtl/btm_ram_*.sv" -match "*'fill'*"

// the epoch strobe and the active group delays are inputs of the resampler, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/btm_dfe.sv" -match "*'regs_epoch'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/btm_dfe.sv" -match "*'regs_group_delay_rd_data'*"
