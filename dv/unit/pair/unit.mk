PAIR_RTL := rtl/btm_pkg.sv rtl/btm_pair_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv \
	rtl/btm_ram_1r1w.sv rtl/btm_pair_fifo.sv rtl/btm_pair_recip.sv rtl/btm_pair_lms_mult.sv \
	rtl/btm_pair_lms.sv rtl/btm_pair_combiner.sv rtl/btm_pair.sv dv/checkers/btm_pair_chk.sv
PAIR_SRC := $(PAIR_RTL) \
	dv/unit/pair/btm_pair_model_pkg.sv dv/unit/pair/tb_btm_pair.sv

# one channel: every tick meets the state write-back turnaround
TESTS += pair_c1
pair_c1_CYCLES := 20000
pair_c1_TOP := tb_btm_pair
pair_c1_SRC := $(PAIR_SRC)
pair_c1_PARAMS := -GNumChannels=1 -GNumModulators=2
pair_c1_ARGS := +seed=1 +ready_pct=70 +gap_pct=20 +max_cycles=$(pair_c1_CYCLES)

TESTS += pair_c5
pair_c5_CYCLES := 40000
pair_c5_TOP := tb_btm_pair
pair_c5_SRC := $(PAIR_SRC)
pair_c5_PARAMS := -GNumChannels=5 -GNumModulators=2
pair_c5_ARGS := +seed=2 +ready_pct=60 +gap_pct=15 +max_cycles=$(pair_c5_CYCLES)

# back to back input, sink always ready
TESTS += pair_c5_stream
pair_c5_stream_CYCLES := 40000
pair_c5_stream_TOP := tb_btm_pair
pair_c5_stream_SRC := $(PAIR_SRC)
pair_c5_stream_PARAMS := -GNumChannels=5 -GNumModulators=2
pair_c5_stream_BUILD := pair_c5
pair_c5_stream_ARGS := +seed=3 +ready_pct=100 +gap_pct=0 +max_cycles=$(pair_c5_stream_CYCLES)

TESTS += pair_m1_c5
pair_m1_c5_CYCLES := 5000
pair_m1_c5_TOP := tb_btm_pair
pair_m1_c5_SRC := $(PAIR_SRC)
pair_m1_c5_PARAMS := -GNumChannels=5 -GNumModulators=1
pair_m1_c5_ARGS := +seed=4 +ready_pct=50 +gap_pct=10 +max_cycles=$(pair_m1_c5_CYCLES)
