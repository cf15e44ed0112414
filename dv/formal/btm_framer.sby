[tasks]
record
flow
reach

[options]
record: mode prove
record: depth 16
flow: mode prove
reach: mode cover
reach: depth 16

[engines]
record: smtbmc yices
flow: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS --top btm_framer_fv btm_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_framer_fifo.sv btm_framer.sv btm_framer_fv.sv
prep -top btm_framer_fv
techmap t:$shift t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq
record: chformal -assert -remove btm_framer_fv/t:$check btm_framer_fv/record_* btm_framer_fv/lemma_* %u %d
flow: chformal -assert -remove btm_framer_fv/t:$check btm_framer_fv/flow_* %d
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_framer_fifo.sv
rtl/btm_framer.sv
dv/formal/btm_framer_fv.sv
