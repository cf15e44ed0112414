`verilator_config

// the random fill of the RAM models is built from whole 32-bit words and only the low Width bits are kept
lint_off -rule UNUSEDSIGNAL -file "*rtl/btm_ram_*.sv" -match "*'fill'*"

// the pulse field is named as in the PTP document, and Verilator's C++ output renames it
lint_off -rule SYMRSVDWORD -file "*rtl/btm_ptp_pkg.sv" -match "*synchronized*"
