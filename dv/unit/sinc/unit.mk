SINC_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_sinc.sv \
	dv/checkers/btm_sinc_chk.sv dv/unit/sinc/tb_btm_sinc.sv

# each run is about 7 x words x (100 / valid_pct) cycles plus drains, well under 1 M cycles
TESTS += sinc_s1
sinc_s1_TOP := tb_btm_sinc
sinc_s1_SRC := $(SINC_SRC)
sinc_s1_PARAMS := -GNumStreams=1
sinc_s1_BUILD := sinc_s1
sinc_s1_ARGS := +seed=1 +words=3000
sinc_s1_CYCLES := 400000

TESTS += sinc_s5
sinc_s5_TOP := tb_btm_sinc
sinc_s5_SRC := $(SINC_SRC)
sinc_s5_PARAMS := -GNumStreams=5
sinc_s5_BUILD := sinc_s5
sinc_s5_ARGS := +seed=2 +words=6000
sinc_s5_CYCLES := 600000

TESTS += sinc_s256
sinc_s256_TOP := tb_btm_sinc
sinc_s256_SRC := $(SINC_SRC)
sinc_s256_PARAMS := -GNumStreams=256
sinc_s256_BUILD := sinc_s256
sinc_s256_ARGS := +seed=3 +words=30000 +ready_pct=80
sinc_s256_CYCLES := 2500000
