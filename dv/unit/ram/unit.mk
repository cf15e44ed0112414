TESTS += ram_wrappers
ram_wrappers_TOP := tb_btm_ram
ram_wrappers_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_ram_1r1w.sv dv/unit/ram/tb_btm_ram.sv
ram_wrappers_ARGS := +seed=1
