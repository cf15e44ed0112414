[tasks]
sched
bound
reach

[options]
sched: mode bmc
sched: depth 28
bound: mode bmc
bound: depth 28
reach: mode cover
reach: depth 24

[engines]
sched: abc bmc3
bound: abc bmc3
reach: smtbmc yices

[script]
sched: read_slang -D SYNTHESIS --top btm_droop_fv -G NumStreams=2 btm_pkg.sv btm_coef_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_droop_csa.sv btm_droop.sv btm_droop_fv.sv
bound: read_slang -D SYNTHESIS --top btm_droop_fv -G NumStreams=2 -G Draining=1 btm_pkg.sv btm_coef_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_droop_csa.sv btm_droop.sv btm_droop_fv.sv
reach: read_slang -D SYNTHESIS --top btm_droop_fv -G NumStreams=2 btm_pkg.sv btm_coef_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_droop_csa.sv btm_droop.sv btm_droop_fv.sv
prep -top btm_droop_fv
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq
splitnets
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean
setundef -undriven -anyseq
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_coef_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_droop_csa.sv
rtl/btm_droop.sv
dv/formal/btm_droop_fv.sv
