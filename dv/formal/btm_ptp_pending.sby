[tasks]
apply
reach

[options]
apply: mode prove
reach: mode cover
reach: depth 12

[engines]
apply: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS --top btm_ptp_pending_fv btm_ptp_pending.sv btm_ptp_pending_fv.sv
prep -top btm_ptp_pending_fv
memory_map
opt -fast
setundef -anyseq
reach: chformal -assert -remove

[files]
rtl/btm_ptp_pending.sv
dv/formal/btm_ptp_pending_fv.sv
