[tasks]
trim
reach

[options]
trim: mode prove
trim: depth 6
reach: mode cover
reach: depth 40

[engines]
trim: smtbmc yices
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS --blackboxed-module btm_pair_lms_mult --blackboxed-module btm_pair_recip --top btm_pair_trim_fv -G NumChannels=1 btm_pkg.sv btm_pair_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_ram_1r1w.sv btm_pair_recip.sv btm_pair_lms_mult.sv btm_pair_lms.sv btm_pair_trim_fv.sv
prep -top btm_pair_trim_fv
cutpoint -blackbox
flatten
cutpoint w:u_dut.out_trim
opt_clean
splitcells
splitnets
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq
setundef -undriven -anyseq
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_pair_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_ram_1r1w.sv
rtl/btm_pair_recip.sv
rtl/btm_pair_lms_mult.sv
rtl/btm_pair_lms.sv
dv/formal/btm_pair_trim_fv.sv
