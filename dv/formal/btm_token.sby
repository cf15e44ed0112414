[tasks]
ticks
reach

[options]
ticks: mode bmc
ticks: depth 22
reach: mode cover
reach: depth 40

[engines]
ticks: abc bmc3
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS --top btm_token_fv btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ctx_fifo.sv btm_fir_csa_tree.sv btm_token_slew.sv btm_token_datapath.sv btm_token_gen.sv btm_token_fv.sv
prep -top btm_token_fv
cutpoint w:u_dut.u_fifo.ram_rdata w:u_dut.u_datapath.upper_s8_q w:u_dut.u_datapath.middle_s8_q w:u_dut.u_datapath.carry_s8_q w:u_dut.u_datapath.local_tick_length w:u_dut.u_datapath.slewing
opt_clean
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean
memory_map
opt -fast
setundef -anyseq
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_ctx_fifo.sv
rtl/btm_fir_csa_tree.sv
rtl/btm_token_slew.sv
rtl/btm_token_datapath.sv
rtl/btm_token_gen.sv
dv/formal/btm_token_fv.sv
