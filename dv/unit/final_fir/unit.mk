FINAL_FIR_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_ram_1r1w.sv \
	rtl/btm_fir_csa_tree.sv rtl/btm_fir_mac.sv rtl/btm_fir_input_buffer.sv rtl/btm_final_fir.sv \
	dv/checkers/btm_final_fir_chk.sv dv/unit/final_fir/btm_final_fir_model_pkg.sv \
	dv/unit/final_fir/tb_btm_final_fir.sv

# bank switch and reload, stop and restart, reset, each in mid-traffic
FINAL_FIR_EVENTS := +switch +run_toggle +reset_mid

# three channels, whole ticks back to back, 300 ticks wrap the 256-sample history
TESTS += final_fir_lin64_c3
final_fir_lin64_c3_CYCLES := 1000000
final_fir_lin64_c3_TOP := tb_btm_final_fir
final_fir_lin64_c3_SRC := $(FINAL_FIR_SRC)
final_fir_lin64_c3_PARAMS := -GNumChannels=3 -GMaxTaps=256
final_fir_lin64_c3_BUILD := finalfir_c3_t256
final_fir_lin64_c3_ARGS := +seed=1 +mode0=0 +len0=64 +mode1=1 +len1=256 +ticks=300 +ready_pct=70 \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_lin64_c3_CYCLES)

TESTS += final_fir_min64_c3
final_fir_min64_c3_CYCLES := 600000
final_fir_min64_c3_TOP := tb_btm_final_fir
final_fir_min64_c3_SRC := $(FINAL_FIR_SRC)
final_fir_min64_c3_PARAMS := -GNumChannels=3 -GMaxTaps=256
final_fir_min64_c3_BUILD := finalfir_c3_t256
final_fir_min64_c3_ARGS := +seed=2 +mode0=1 +len0=64 +mode1=0 +len1=256 +ticks=300 +ready_pct=50 +swap_banks \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_min64_c3_CYCLES)

# all inputs and coefficients at full scale, accumulator at 2^54
TESTS += final_fir_extreme_c3
final_fir_extreme_c3_CYCLES := 1100000
final_fir_extreme_c3_TOP := tb_btm_final_fir
final_fir_extreme_c3_SRC := $(FINAL_FIR_SRC)
final_fir_extreme_c3_PARAMS := -GNumChannels=3 -GMaxTaps=256
final_fir_extreme_c3_BUILD := finalfir_c3_t256
final_fir_extreme_c3_ARGS := +seed=3 +mode0=0 +len0=256 +mode1=1 +len1=256 +ticks=260 +ready_pct=80 +extreme +switch \
	+cycle_limit=$(final_fir_extreme_c3_CYCLES)

# tone at -1 dBFS through a lowpass, pre-added pairs beyond 24 bits
TESTS += final_fir_lin256_tone_c1
final_fir_lin256_tone_c1_CYCLES := 700000
final_fir_lin256_tone_c1_TOP := tb_btm_final_fir
final_fir_lin256_tone_c1_SRC := $(FINAL_FIR_SRC)
final_fir_lin256_tone_c1_PARAMS := -GNumChannels=1 -GMaxTaps=256
final_fir_lin256_tone_c1_BUILD := finalfir_c1_t256
final_fir_lin256_tone_c1_ARGS := +seed=4 +mode0=0 +len0=256 +mode1=1 +len1=256 +ticks=600 +ready_pct=60 +tone \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_lin256_tone_c1_CYCLES)

TESTS += final_fir_min256_tone_c1
final_fir_min256_tone_c1_CYCLES := 300000
final_fir_min256_tone_c1_TOP := tb_btm_final_fir
final_fir_min256_tone_c1_SRC := $(FINAL_FIR_SRC)
final_fir_min256_tone_c1_PARAMS := -GNumChannels=1 -GMaxTaps=256
final_fir_min256_tone_c1_BUILD := finalfir_c1_t256
final_fir_min256_tone_c1_ARGS := +seed=5 +mode0=1 +len0=256 +mode1=0 +len1=64 +ticks=600 +ready_pct=60 +tone \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_min256_tone_c1_CYCLES)

# full channel count at the r = 0 tick period with no output stall: input ready never low
TESTS += final_fir_budget_c128
final_fir_budget_c128_CYCLES := 4000000
final_fir_budget_c128_TOP := tb_btm_final_fir
final_fir_budget_c128_SRC := $(FINAL_FIR_SRC)
final_fir_budget_c128_PARAMS := -GNumChannels=128 -GMaxTaps=256
final_fir_budget_c128_BUILD := finalfir_c128_t256
final_fir_budget_c128_ARGS := +seed=6 +mode0=0 +len0=256 +mode1=1 +len1=256 +ticks=20 +tick_cycles=51200 \
	+ready_pct=100 +check_ready +switch +cycle_limit=$(final_fir_budget_c128_CYCLES)

# full channel count, ticks back to back with output stalls
TESTS += final_fir_stress_c128
final_fir_stress_c128_CYCLES := 3500000
final_fir_stress_c128_TOP := tb_btm_final_fir
final_fir_stress_c128_SRC := $(FINAL_FIR_SRC)
final_fir_stress_c128_PARAMS := -GNumChannels=128 -GMaxTaps=256
final_fir_stress_c128_BUILD := finalfir_c128_t256
final_fir_stress_c128_ARGS := +seed=7 +mode0=1 +len0=256 +mode1=0 +len1=64 +ticks=90 +ready_pct=60 \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_stress_c128_CYCLES)

# smallest history, odd and oversized lengths clamp to 64
TESTS += final_fir_t64_c1
final_fir_t64_c1_CYCLES := 100000
final_fir_t64_c1_TOP := tb_btm_final_fir
final_fir_t64_c1_SRC := $(FINAL_FIR_SRC)
final_fir_t64_c1_PARAMS := -GNumChannels=1 -GMaxTaps=64
final_fir_t64_c1_BUILD := finalfir_c1_t64
final_fir_t64_c1_ARGS := +seed=8 +mode0=0 +len0=65 +mode1=1 +len1=200 +ticks=200 +ready_pct=50 \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_t64_c1_CYCLES)

# channel count and history length that are not powers of two
TESTS += final_fir_t96_c5
final_fir_t96_c5_CYCLES := 400000
final_fir_t96_c5_TOP := tb_btm_final_fir
final_fir_t96_c5_SRC := $(FINAL_FIR_SRC)
final_fir_t96_c5_PARAMS := -GNumChannels=5 -GMaxTaps=96
final_fir_t96_c5_BUILD := finalfir_c5_t96
final_fir_t96_c5_ARGS := +seed=9 +mode0=0 +len0=96 +mode1=1 +len1=80 +ticks=200 +ready_pct=70 +swap_banks \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_t96_c5_CYCLES)

# heavy output stall with the shortest jobs, so both output slots fill and job starts wait
TESTS += final_fir_stall_c3
final_fir_stall_c3_CYCLES := 1000000
final_fir_stall_c3_TOP := tb_btm_final_fir
final_fir_stall_c3_SRC := $(FINAL_FIR_SRC)
final_fir_stall_c3_PARAMS := -GNumChannels=3 -GMaxTaps=256
final_fir_stall_c3_BUILD := finalfir_c3_t256
final_fir_stall_c3_ARGS := +seed=10 +mode0=0 +len0=64 +mode1=1 +len1=64 +ticks=150 +ready_pct=3 \
	$(FINAL_FIR_EVENTS) +cycle_limit=$(final_fir_stall_c3_CYCLES)

# ticks into an idle lane with the output never stalled, so every tick is served without a stall
TESTS += final_fir_clean_c3
final_fir_clean_c3_CYCLES := 60000
final_fir_clean_c3_TOP := tb_btm_final_fir
final_fir_clean_c3_SRC := $(FINAL_FIR_SRC)
final_fir_clean_c3_PARAMS := -GNumChannels=3 -GMaxTaps=256
final_fir_clean_c3_BUILD := finalfir_c3_t256
final_fir_clean_c3_ARGS := +seed=11 +mode0=1 +len0=64 +mode1=0 +len1=64 +ticks=40 +tick_cycles=400 \
	+ready_pct=100 +check_ready +check_span +cycle_limit=$(final_fir_clean_c3_CYCLES)
