[tasks]
jobs_s1 jobs s1
jobs_s2 jobs s2
jobs_free_s2 jobs fs2
stream_s1 stream s1
reach_s1 reach s1

[options]
jobs: mode prove
jobs: depth 12
stream: mode bmc
stream: depth 24
reach: mode cover
reach: depth 40

[engines]
jobs: smtbmc yices
stream: abc bmc3
reach: smtbmc yices

[script]
s1: read_slang -D SYNTHESIS --top btm_halfband_fv -G NumStreams=1 btm_pkg.sv btm_coef_pkg.sv btm_hb_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_hb_fifo.sv btm_hb_arbiter.sv btm_hb_csa_tree.sv btm_hb_filter.sv btm_hb_datapath.sv btm_halfband.sv btm_halfband_fv.sv
s2: read_slang -D SYNTHESIS --top btm_halfband_fv -G NumStreams=2 btm_pkg.sv btm_coef_pkg.sv btm_hb_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_hb_fifo.sv btm_hb_arbiter.sv btm_hb_csa_tree.sv btm_hb_filter.sv btm_hb_datapath.sv btm_halfband.sv btm_halfband_fv.sv
fs2: read_slang -D SYNTHESIS --top btm_halfband_fv -G NumStreams=2 -G SteadyConfig=0 btm_pkg.sv btm_coef_pkg.sv btm_hb_pkg.sv btm_ram_core.sv btm_ram_sp.sv btm_hb_fifo.sv btm_hb_arbiter.sv btm_hb_csa_tree.sv btm_hb_filter.sv btm_hb_datapath.sv btm_halfband.sv btm_halfband_fv.sv
prep -top btm_halfband_fv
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
jobs: chformal -assert -remove btm_halfband_fv/t:$check btm_halfband_fv/queue_* btm_halfband_fv/job_* btm_halfband_fv/progress_* btm_halfband_fv/lemma_* %u %u %u %d
stream: chformal -assert -remove btm_halfband_fv/t:$check btm_halfband_fv/stream_* %d
reach: chformal -assert -remove

[files]
rtl/btm_pkg.sv
rtl/btm_coef_pkg.sv
rtl/btm_hb_pkg.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_hb_fifo.sv
rtl/btm_hb_arbiter.sv
rtl/btm_hb_csa_tree.sv
rtl/btm_hb_filter.sv
rtl/btm_hb_datapath.sv
rtl/btm_halfband.sv
dv/formal/btm_halfband_fv.sv
