[tasks]
order_s2 order s2
window_s1 window s1
reach_s1 reach s1

[options]
order: mode bmc
order: depth 44
window: mode bmc
window: depth 30
reach: mode cover
reach: depth 30

[engines]
order: abc bmc3
window: abc bmc3
reach: smtbmc yices

[script]
s1: read_slang -D SYNTHESIS --top btm_resampler_fv -G NumChannels=1 -G NumModulators=1 btm_pkg.sv btm_resampler_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ram_1r1w.sv btm_hb_fifo.sv btm_resampler_history.sv btm_resampler_position.sv btm_resampler_mac.sv btm_resampler.sv btm_resampler_fv.sv
s2: read_slang -D SYNTHESIS --top btm_resampler_fv -G NumChannels=1 -G NumModulators=2 btm_pkg.sv btm_resampler_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ram_1r1w.sv btm_hb_fifo.sv btm_resampler_history.sv btm_resampler_position.sv btm_resampler_mac.sv btm_resampler.sv btm_resampler_fv.sv
prep -top btm_resampler_fv
cutpoint w:u_dut.u_position.u_s10_q w:u_dut.mac_sample w:u_dut.mac_flags
opt_clean
order: chformal -assert -remove btm_resampler_fv/t:$check btm_resampler_fv/issue_* btm_resampler_fv/output_* btm_resampler_fv/history_* %u %u %d
window: chformal -assert -remove btm_resampler_fv/t:$check btm_resampler_fv/window_* %d
reach: chformal -assert -remove
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean
memory_map
opt -fast
setundef -anyseq

[files]
rtl/btm_pkg.sv
rtl/btm_resampler_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_ram_1r1w.sv
rtl/btm_hb_fifo.sv
rtl/btm_resampler_history.sv
rtl/btm_resampler_position.sv
rtl/btm_resampler_mac.sv
rtl/btm_resampler.sv
dv/formal/btm_resampler_fv.sv
