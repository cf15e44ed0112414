FRAMER_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_framer_fifo.sv \
	rtl/btm_framer.sv dv/checkers/btm_axis_chk.sv dv/checkers/btm_framer_chk.sv \
	dv/unit/framer/btm_framer_model_pkg.sv dv/unit/framer/tb_btm_framer.sv

# one channel, including more than 65535 records lost in a row
TESTS += framer_c1
framer_c1_CYCLES := 150000
framer_c1_TOP := tb_btm_framer
framer_c1_SRC := $(FRAMER_SRC)
framer_c1_PARAMS := -GNumChannels=1
framer_c1_ARGS := +seed=1 +ready_pct=70 +gap_pct=20 +saturate=1 +max_cycles=$(framer_c1_CYCLES)

TESTS += framer_c2
framer_c2_CYCLES := 20000
framer_c2_TOP := tb_btm_framer
framer_c2_SRC := $(FRAMER_SRC)
framer_c2_PARAMS := -GNumChannels=2
framer_c2_ARGS := +seed=2 +ready_pct=50 +gap_pct=10 +max_cycles=$(framer_c2_CYCLES)

TESTS += framer_c7
framer_c7_CYCLES := 40000
framer_c7_TOP := tb_btm_framer
framer_c7_SRC := $(FRAMER_SRC)
framer_c7_PARAMS := -GNumChannels=7
framer_c7_ARGS := +seed=3 +ready_pct=60 +gap_pct=30 +max_cycles=$(framer_c7_CYCLES)

# back to back samples
TESTS += framer_c8
framer_c8_CYCLES := 40000
framer_c8_TOP := tb_btm_framer
framer_c8_SRC := $(FRAMER_SRC)
framer_c8_PARAMS := -GNumChannels=8
framer_c8_ARGS := +seed=4 +ready_pct=80 +gap_pct=0 +max_cycles=$(framer_c8_CYCLES)

TESTS += framer_c128
framer_c128_CYCLES := 150000
framer_c128_TOP := tb_btm_framer
framer_c128_SRC := $(FRAMER_SRC)
framer_c128_PARAMS := -GNumChannels=128
framer_c128_ARGS := +seed=5 +ready_pct=60 +gap_pct=10 +max_cycles=$(framer_c128_CYCLES)
