[tasks]
epoch proof
hold proof
coef proof
delay_engine proof
delay_host proof
stale
reach

[options]
proof: mode prove
stale: mode prove
stale: depth 8
reach: mode cover
reach: depth 16

[engines]
proof: abc pdr
stale: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS --blackboxed-module btm_regs_crc --top btm_regs_fv btm_pkg.sv btm_ptp_pkg.sv btm_pair_pkg.sv btm_regs_pkg.sv btm_ram_1r1w.sv btm_regs_crc.sv btm_regs_decode.sv btm_regs_apb.sv btm_regs_counter.sv btm_regs_events.sv btm_regs_apply.sv btm_regs_coef.sv btm_regs_group_delay.sv btm_regs_chain.sv btm_regs_servo.sv btm_regs_shadow.sv btm_regs_time.sv btm_regs_ptp.sv btm_regs.sv btm_regs_fv.sv
hierarchy -top btm_regs_fv
cutpoint -blackbox
prep -top btm_regs_fv
epoch: chformal -assert -remove btm_regs_fv/t:$check btm_regs_fv/epoch_* %d
hold: chformal -assert -remove btm_regs_fv/t:$check btm_regs_fv/hold_* %d
coef: chformal -assert -remove btm_regs_fv/t:$check btm_regs_fv/coef_* %d
delay_engine: chformal -assert -remove btm_regs_fv/t:$check btm_regs_fv/delay_engine_* %d
delay_host: chformal -assert -remove btm_regs_fv/t:$check btm_regs_fv/delay_host_* %d
stale: chformal -assert -remove btm_regs_fv/t:$check btm_regs_fv/stale_* btm_regs_fv/lemma_* %u %d
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_pair_pkg.sv
rtl/btm_ptp_pkg.sv
rtl/btm_regs_pkg.sv
rtl/btm_ram_1r1w.sv
rtl/btm_regs_crc.sv
rtl/btm_regs_decode.sv
rtl/btm_regs_apb.sv
rtl/btm_regs_counter.sv
rtl/btm_regs_events.sv
rtl/btm_regs_apply.sv
rtl/btm_regs_coef.sv
rtl/btm_regs_group_delay.sv
rtl/btm_regs_chain.sv
rtl/btm_regs_servo.sv
rtl/btm_regs_shadow.sv
rtl/btm_regs_time.sv
rtl/btm_regs_ptp.sv
rtl/btm_regs.sv
dv/formal/btm_regs_fv.sv
