[tasks]
sched
bound
reach

[options]
sched: mode bmc
sched: depth 28
bound: mode prove
bound: depth 12
reach: mode cover
reach: depth 24

[engines]
sched: abc bmc3
bound: smtbmc yices
reach: smtbmc yices

[script]
sched: read_slang -D SYNTHESIS --top btm_sinc_fv -G NumStreams=2 btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_sinc.sv btm_sinc_fv.sv
bound: read_slang -D SYNTHESIS --top btm_sinc_fv -G NumStreams=2 -G Draining=1 btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_sinc.sv btm_sinc_fv.sv
reach: read_slang -D SYNTHESIS --top btm_sinc_fv -G NumStreams=2 btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_sinc.sv btm_sinc_fv.sv
prep -top btm_sinc_fv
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
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_sinc.sv
dv/formal/btm_sinc_fv.sv
