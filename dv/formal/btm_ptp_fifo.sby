[tasks]
order
order16
reach

[options]
order: mode prove
order16: mode prove
reach: mode cover
reach: depth 12

[engines]
order: abc pdr
order16: abc pdr
reach: smtbmc yices

[script]
order16: read_slang -D SYNTHESIS --top btm_ptp_fifo_fv -G Depth=16 -G Width=6 btm_ptp_fifo.sv btm_ptp_fifo_fv.sv
~order16: read_slang -D SYNTHESIS --top btm_ptp_fifo_fv btm_ptp_fifo.sv btm_ptp_fifo_fv.sv
prep -top btm_ptp_fifo_fv
memory_map
opt -fast
setundef -anyseq
reach: chformal -assert -remove

[files]
rtl/btm_ptp_fifo.sv
dv/formal/btm_ptp_fifo_fv.sv
