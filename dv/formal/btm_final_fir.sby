[tasks]
sched
bound

[options]
mode bmc
depth 90

[engines]
abc bmc3

[script]
sched: read_slang -D SYNTHESIS --top btm_final_fir_fv -G NumChannels=1 btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ram_1r1w.sv btm_fir_csa_tree.sv btm_fir_mac.sv btm_fir_input_buffer.sv btm_final_fir.sv btm_final_fir_fv.sv
bound: read_slang -D SYNTHESIS --top btm_final_fir_fv -G NumChannels=1 -G Draining=1 btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ram_1r1w.sv btm_fir_csa_tree.sv btm_fir_mac.sv btm_fir_input_buffer.sv btm_final_fir.sv btm_final_fir_fv.sv
prep -top btm_final_fir_fv
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq
splitcells
splitnets
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean
setundef -undriven -anyseq

[files]
rtl/btm_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_ram_1r1w.sv
rtl/btm_fir_csa_tree.sv
rtl/btm_fir_mac.sv
rtl/btm_fir_input_buffer.sv
rtl/btm_final_fir.sv
dv/formal/btm_final_fir_fv.sv
