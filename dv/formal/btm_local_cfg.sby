[tasks]
switch
reach

[options]
switch: mode prove
reach: mode cover
reach: depth 8

[engines]
switch: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS --top btm_local_cfg_fv btm_pkg.sv btm_local_cfg.sv btm_local_cfg_fv.sv
prep -top btm_local_cfg_fv
setundef -anyseq
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_local_cfg.sv
dv/formal/btm_local_cfg_fv.sv
