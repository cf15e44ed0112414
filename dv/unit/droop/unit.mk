DROOP_SRC := rtl/btm_pkg.sv rtl/btm_coef_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv \
	rtl/btm_droop_csa.sv rtl/btm_droop.sv dv/checkers/btm_droop_chk.sv dv/unit/droop/tb_btm_droop.sv

# each run is about 7 x inputs x (100 / valid_pct) cycles plus drains, well under 1 M cycles
TESTS += droop_s1
droop_s1_TOP := tb_btm_droop
droop_s1_SRC := $(DROOP_SRC)
droop_s1_PARAMS := -GNumStreams=1
droop_s1_BUILD := droop_s1
droop_s1_ARGS := +seed=1 +inputs=3000
droop_s1_CYCLES := 400000

TESTS += droop_s5
droop_s5_TOP := tb_btm_droop
droop_s5_SRC := $(DROOP_SRC)
droop_s5_PARAMS := -GNumStreams=5
droop_s5_BUILD := droop_s5
droop_s5_ARGS := +seed=2 +inputs=6000
droop_s5_CYCLES := 600000

TESTS += droop_s256
droop_s256_TOP := tb_btm_droop
droop_s256_SRC := $(DROOP_SRC)
droop_s256_PARAMS := -GNumStreams=256
droop_s256_BUILD := droop_s256
droop_s256_ARGS := +seed=3 +inputs=30000 +ready_pct=80
droop_s256_CYCLES := 2500000

# output held until the queue is full and the input waits, several times
TESTS += droop_full_s1
droop_full_s1_TOP := tb_btm_droop
droop_full_s1_SRC := $(DROOP_SRC)
droop_full_s1_PARAMS := -GNumStreams=1
droop_full_s1_BUILD := droop_s1
droop_full_s1_ARGS := +seed=4 +full_stalls=6 +inputs=200
droop_full_s1_CYCLES := 120000

TESTS += droop_full_s5
droop_full_s5_TOP := tb_btm_droop
droop_full_s5_SRC := $(DROOP_SRC)
droop_full_s5_PARAMS := -GNumStreams=5
droop_full_s5_BUILD := droop_s5
droop_full_s5_ARGS := +seed=5 +full_stalls=6 +inputs=200
droop_full_s5_CYCLES := 120000
