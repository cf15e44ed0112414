rtl/btm_pkg.sv
rtl/btm_coef_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_ram_1r1w.sv
rtl/btm_sync.sv
rtl/btm_reset_sync.sv
rtl/btm_dfe.sv
