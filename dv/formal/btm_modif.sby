[tasks]
timed

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top btm_modif_fv btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ram_1r1w.sv btm_modif_buffer.sv btm_modif_serial.sv btm_modif_detect.sv btm_modif_fv.sv
prep -top btm_modif_fv

[files]
rtl/btm_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_ram_1r1w.sv
rtl/btm_modif_buffer.sv
rtl/btm_modif_serial.sv
rtl/btm_modif_detect.sv
dv/formal/btm_modif_fv.sv
