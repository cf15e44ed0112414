# top-level tests of btm_dfe (tb_btm_dfe), one binary per parameter set
TOP_RTL = $(shell sed -e 's/\#.*//' rtl/btm_dfe.f 2>/dev/null)
TOP_CHECKERS = $(foreach f,$(sort $(wildcard dv/checkers/btm_*_chk.sv)),$(if $(filter rtl/$(patsubst %_chk.sv,%,$(notdir $(f))).sv,$(TOP_RTL)),$(f)))
# protocol checkers, bound at btm_regs and btm_framer and by btm_dfe_chk at the top's ports
TOP_CHECKERS += dv/checkers/btm_apb_chk.sv dv/checkers/btm_axis_chk.sv
TOP_TB = dv/tb/btm_tb_if.sv dv/tb/btm_tb_pkg.sv dv/model/btm_model_pkg.sv dv/tb/tb_btm_dfe.sv \
	$(wildcard dv/tb/*.svh) $(wildcard dv/model/*.svh)
TOP_SRC = $(TOP_RTL) $(TOP_CHECKERS) $(TOP_TB)

# testbench components alone: modulator spectrum and density, record parser, crc
TESTS += tb_selftest
tb_selftest_TOP := tb_btm_tb_selftest
tb_selftest_SRC := rtl/btm_pkg.sv rtl/btm_coef_pkg.sv dv/tb/btm_tb_if.sv dv/tb/btm_tb_pkg.sv \
	dv/model/btm_model_pkg.sv dv/tb/tb_btm_tb_selftest.sv
tb_selftest_CYCLES := 2000

# name, build, parameters, plusargs and cycle budget of each top-level test
define top_test
$(1)_TOP := tb_btm_dfe
$(1)_SRC = $$(TOP_SRC)
$(1)_BUILD := $(2)
$(1)_PARAMS := $(3)
$(1)_CYCLES := $(5)
$(1)_ARGS := $(4) +cycles=$(5)
endef

C1M2 := -GNumChannels=1 -GNumModulators=2 -GMaxTaps=256
C2M2 := -GNumChannels=2 -GNumModulators=2 -GMaxTaps=256
C4M2 := -GNumChannels=4 -GNumModulators=2 -GMaxTaps=256
C5M2 := -GNumChannels=5 -GNumModulators=2 -GMaxTaps=256
C3M1 := -GNumChannels=3 -GNumModulators=1 -GMaxTaps=256
C16M2 := -GNumChannels=16 -GNumModulators=2 -GMaxTaps=256
C128M2 := -GNumChannels=128 -GNumModulators=2 -GMaxTaps=256

TOP_FAST := top_smoke top_rate1 top_rate2 top_rate3 top_rate4 top_lin256_c2 top_min256_c2 \
	top_m1_c3 top_reconfigure top_backpressure top_crc top_unstable top_reset \
	top_timepulse top_ppm_minus top_power5
TOP_FAST += top_timing_p50_r0_l64 top_stop_protect

# kept out of the fast tier, each with the tests of CI that cover what it adds: top_c5 (random
# ready by top_backpressure, C = 5 by final_fir_t96_c5, pair_c5 and pair_m1_c5), top_ppm_plus (the
# same stimulus in top_timing_p50_r0_l64), top_power7 and top_power11 (a synchronizer that starts
# in reset by top_power5, r = 2 by halfband_s256_r2 and token_rate2, 256 taps at C = 2 by
# top_min256_c2). CI_MOVED in the Makefile takes more top-level tests out of CI, and the
# verification document names what covers each of them
TOP_LONG := top_c5 top_ppm_plus top_power7 top_power11
TOP_LONG += top_c4 top_c16 top_c128 top_rate3_settled top_rate4_settled \
	top_timing_m50_r0_l64 top_timing_p50_r0_l256 top_timing_m50_r0_l256 top_timing_p50_r2_l64 \
	top_timing_m50_r2_l64 top_timing_p50_r2_l256 top_timing_m50_r2_l256 top_timing_p50_r1_l64 \
	top_timing_m50_r1_l64 top_timing_p50_r3_l64 top_timing_m50_r3_l64 top_timing_p50_r4_l64 \
	top_timing_m50_r4_l64 top_timing_p50_r0_m64 top_timing_m50_r0_m64 top_holdover_under \
	top_holdover_over top_holdover_late top_bank_shorten top_rate_epoch_two top_rate_epoch_none

$(eval $(call top_test,top_smoke,top_c1_m2,$(C1M2),+test=smoke +check_clock_phase +ready_hold=256 +seed=1,9000000))
$(eval $(call top_test,top_rate1,top_c1_m2,$(C1M2),+test=run +rate=1 +taps=64 +minimum=1 +records=24 +seed=2,8000000))
$(eval $(call top_test,top_rate2,top_c1_m2,$(C1M2),+test=run +rate=2 +taps=64 +records=12 +seed=3,16000000))
$(eval $(call top_test,top_rate3,top_c1_m2,$(C1M2),+test=run +rate=3 +taps=64 +records=8 +seed=4,27000000))
$(eval $(call top_test,top_rate4,top_c1_m2,$(C1M2),+test=run +rate=4 +taps=64 +minimum=1 +records=5 +seed=5,20000000))
$(eval $(call top_test,top_lin256_c2,top_c2_m2,$(C2M2),+test=run +taps=256 +records=40 +amplitude=0.55 +seed=6,14000000))
$(eval $(call top_test,top_min256_c2,top_c2_m2,$(C2M2),+test=run +taps=256 +minimum=1 +records=40 +capture_a=399 +capture_b=0 +phase=399 +seed=7,8000000))
$(eval $(call top_test,top_c5,top_c5_m2,$(C5M2),+test=run +taps=64 +records=30 +ready=0.5 +seed=8,9000000))
$(eval $(call top_test,top_m1_c3,top_c3_m1,$(C3M1),+test=run +taps=64 +minimum=1 +records=30 +seed=9,8000000))
$(eval $(call top_test,top_reconfigure,top_c1_m2,$(C1M2),+test=reconfigure +records=12 +seed=10,48000000))
$(eval $(call top_test,top_backpressure,top_c2_m2,$(C2M2),+test=backpressure +seed=11,28000000))
$(eval $(call top_test,top_crc,top_c1_m2,$(C1M2),+test=crc +seed=12,20000000))
$(eval $(call top_test,top_unstable,top_c2_m2,$(C2M2),+test=unstable +seed=13,27000000))
$(eval $(call top_test,top_reset,top_c1_m2,$(C1M2),+test=reset +seed=14,16000000))
$(eval $(call top_test,top_timepulse,top_c1_m2,$(C1M2),+test=timepulse +seed=15,27000000))
$(eval $(call top_test,top_ppm_plus,top_c1_m2,$(C1M2),+test=run +offset_ppm=50 +drift_ppm=0.01 +jitter_ns=15 +records=60 +seed=16,15000000))
$(eval $(call top_test,top_ppm_minus,top_c1_m2,$(C1M2),+test=run +offset_ppm=-50 +jitter_ns=15 +records=60 +seed=17,15000000))

# power-up states that start the reset synchronizer in reset
$(eval $(call top_test,top_power5,top_c1_m2,$(C1M2),+test=run +taps=64 +records=8 +seed=31 +verilator+seed+5,5000000))
$(eval $(call top_test,top_power7,top_c1_m2,$(C1M2),+test=run +rate=2 +taps=64 +records=4 +seed=32 +verilator+seed+7,20000000))
$(eval $(call top_test,top_power11,top_c2_m2,$(C2M2),+test=run +taps=256 +records=8 +seed=33 +verilator+seed+11,10000000))
$(eval $(call top_test,top_reset_phase,top_c1_m2,$(C1M2),+test=reset +check_clock_phase +seed=34,16000000))

# timing target: tone phase against the true grid instants at +/-50 ppm, 0.01 ppm/s, 15 ns rms,
# with the grid's own error traced beside it
TIMING_OSCILLATOR := +test=run +timing +grid_trace +jitter_ns=15 +drift_ppm=0.01
TIMING := $(TIMING_OSCILLATOR) +tone_hz=500
$(eval $(call top_test,top_timing_p50_r0_l64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=50 +rate=0 +taps=64 +records=240 +seed=40,30000000))
$(eval $(call top_test,top_timing_m50_r0_l64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=-50 +rate=0 +taps=64 +records=240 +seed=41,30000000))
$(eval $(call top_test,top_timing_p50_r0_l256,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=50 +rate=0 +taps=256 +records=240 +seed=42,36000000))
$(eval $(call top_test,top_timing_m50_r0_l256,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=-50 +rate=0 +taps=256 +records=240 +seed=43,36000000))
$(eval $(call top_test,top_timing_p50_r2_l64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=50 +rate=2 +taps=64 +records=100 +seed=44,52000000))
$(eval $(call top_test,top_timing_m50_r2_l64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=-50 +rate=2 +taps=64 +records=100 +seed=45,52000000))
$(eval $(call top_test,top_timing_p50_r2_l256,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=50 +rate=2 +taps=256 +records=180 +seed=46,170000000))
$(eval $(call top_test,top_timing_m50_r2_l256,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=-50 +rate=2 +taps=256 +records=180 +seed=47,170000000))

# the other rates at 1 ms pulses (r = 1), 2 ms (r = 3) and 4 ms (r = 4), one record a pulse from
# r = 2 on. r = 3 and 4 fit blocks of 4 records at a quarter of the record rate, because lead, lock
# and settling alone take 50 M and 100 M cycles there. the minimum-phase bank has its phase delay at
# the tone in the delay register.
TIMING_SHORT := $(TIMING_OSCILLATOR) +tone_hz=1000 +timing_block=4
$(eval $(call top_test,top_timing_p50_r1_l64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=50 +rate=1 +taps=64 +records=150 +seed=80,45000000))
$(eval $(call top_test,top_timing_m50_r1_l64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=-50 +rate=1 +taps=64 +records=150 +seed=81,45000000))
$(eval $(call top_test,top_timing_p50_r3_l64,top_c1_m2,$(C1M2),$(TIMING_SHORT) +offset_ppm=50 +rate=3 +taps=64 +records=64 +seed=82,90000000))
$(eval $(call top_test,top_timing_m50_r3_l64,top_c1_m2,$(C1M2),$(TIMING_SHORT) +offset_ppm=-50 +rate=3 +taps=64 +records=64 +seed=83,90000000))
$(eval $(call top_test,top_timing_p50_r4_l64,top_c1_m2,$(C1M2),$(TIMING_SHORT) +offset_ppm=50 +rate=4 +taps=64 +records=80 +seed=84,240000000))
$(eval $(call top_test,top_timing_m50_r4_l64,top_c1_m2,$(C1M2),$(TIMING_SHORT) +offset_ppm=-50 +rate=4 +taps=64 +records=80 +seed=85,240000000))
$(eval $(call top_test,top_timing_p50_r0_m64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=50 +rate=0 +taps=64 +minimum=1 +tone_delay +records=240 +seed=86,30000000))
$(eval $(call top_test,top_timing_m50_r0_m64,top_c1_m2,$(C1M2),$(TIMING) +offset_ppm=-50 +rate=0 +taps=64 +minimum=1 +tone_delay +records=240 +seed=87,30000000))

# corner cases of the grid: holdover return at the step threshold (250 ns here, with a slew rate
# that finishes in 8 ms), the change to a shorter lead, the stop window, rate-change epochs
HOLDOVER := +test=holdover_return +offset_ppm=20 +step_threshold=16777 +slew_rate=2147483648 +records=60 +records_after=140
$(eval $(call top_test,top_holdover_under,top_c1_m2,$(C1M2),$(HOLDOVER) +step_over=0 +seed=50,48000000))
$(eval $(call top_test,top_holdover_over,top_c1_m2,$(C1M2),$(HOLDOVER) +step_over=1 +seed=51,48000000))

# a late return: a 250 ns hit in holdover behind a window of 64 cycles, slewed under a threshold of
# 500 ns
LATE := +test=holdover_late +grid_trace +offset_ppm=20 +jitter_ns=15 +step_threshold=33554 +slew_rate=2147483648
$(eval $(call top_test,top_holdover_late,top_c1_m2,$(C1M2),$(LATE) +window=64 +hit_ns=250 +seed=56,48000000))

$(eval $(call top_test,top_bank_shorten,top_c2_m2,$(C2M2),+test=bank_shorten +offset_ppm=-30 +jitter_ns=15 +records=80 +seed=52,64000000))
$(eval $(call top_test,top_stop_protect,top_c1_m2,$(C1M2),+test=stop_protect +seed=53,30000000))
$(eval $(call top_test,top_rate_epoch_two,top_c1_m2,$(C1M2),+test=rate_epoch +offset_ppm=50 +rate_new=2 +seed=54,48000000))
$(eval $(call top_test,top_rate_epoch_none,top_c1_m2,$(C1M2),+test=rate_epoch +offset_ppm=-50 +rate_new=2 +seed=55,48000000))

$(eval $(call top_test,top_c4,top_c4_m2,$(C4M2),+test=run +taps=256 +records=170 +seed=23,38000000))
$(eval $(call top_test,top_c16,top_c16_m2,$(C16M2),+test=run +taps=256 +records=170 +seed=18,38000000))
$(eval $(call top_test,top_c128,top_c128_m2,$(C128M2),+test=run +taps=256 +minimum=1 +records=20 +seed=19,9000000))
$(eval $(call top_test,top_rate3_settled,top_c1_m2,$(C1M2),+test=run +rate=3 +taps=256 +records=150 +seed=20,260000000))
$(eval $(call top_test,top_rate4_settled,top_c1_m2,$(C1M2),+test=run +rate=4 +taps=64 +records=60 +seed=21,220000000))

TESTS += $(TOP_FAST)

LONG_TESTS += $(TOP_LONG)

# chain against double precision: a 500 Hz / 2^r tone at half scale with the pair loop running on
# short settings, the records, inputs and resampler positions dumped and judged by
# scripts/btm_chain_ref.py (ref-NAME). the 256-tap banks settle after 135 records, 14 M cycles at
# r = 0 but 221 M at r = 4, so r = 4 uses the 64-tap banks (39 records). a linear bank holds the first
# record back by its lead, 13 M cycles for 256 taps at r = 0 and 31 M for 64 taps at r = 4
PRECISION := top_precision_r0_lin top_precision_r0_min top_precision_r4_lin top_precision_r4_min
PRECISION_PAIR := +test=precision +energy_shift=2 +metric_shift=2 +converge_count=32
PRECISION_R0 := $(PRECISION_PAIR) +rate=0 +taps=256 +records=400
PRECISION_R4 := $(PRECISION_PAIR) +rate=4 +taps=64 +records=75
$(eval $(call top_test,top_precision_r0_lin,top_c1_m2,$(C1M2),$(PRECISION_R0) +dump=$(BUILD)/log/top_precision_r0_lin.dump +seed=22,64000000))
$(eval $(call top_test,top_precision_r0_min,top_c1_m2,$(C1M2),$(PRECISION_R0) +minimum=1 +dump=$(BUILD)/log/top_precision_r0_min.dump +seed=24,48000000))
$(eval $(call top_test,top_precision_r4_lin,top_c1_m2,$(C1M2),$(PRECISION_R4) +dump=$(BUILD)/log/top_precision_r4_lin.dump +seed=25,180000000))
$(eval $(call top_test,top_precision_r4_min,top_c1_m2,$(C1M2),$(PRECISION_R4) +minimum=1 +dump=$(BUILD)/log/top_precision_r4_min.dump +seed=26,140000000))
LONG_TESTS += $(PRECISION)

.PHONY: test-long $(addprefix ref-,$(PRECISION))
$(addprefix ref-,$(PRECISION)): ref-%:
	@if $(PYTHON) scripts/btm_chain_ref.py $(BUILD)/log/$*.dump > $(BUILD)/log/ref-$*.log 2>&1; \
	then echo "PASS ref-$*"; echo pass > $(BUILD)/log/ref-$*.result; \
	else echo "FAIL ref-$* (log $(BUILD)/log/ref-$*.log)"; echo fail > $(BUILD)/log/ref-$*.result; fi
	@cat $(BUILD)/log/ref-$*.log

test-long:
	@mkdir -p $(BUILD)/log
	@$(MAKE) --no-print-directory -k -j $(JOBS) TESTS="$(LONG_TESTS)" $(addprefix test-,$(LONG_TESTS)) || true
	@$(MAKE) --no-print-directory -k $(addprefix ref-,$(PRECISION)) || true
	@pass=0; fail=0; \
	for t in $(LONG_TESTS) $(addprefix ref-,$(PRECISION)); do \
		r=$$(cat $(BUILD)/log/$$t.result 2>/dev/null || echo "not run"); \
		if [ "$$r" = pass ]; then pass=$$((pass+1)); else fail=$$((fail+1)); echo "failed: $$t ($$r)"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# the counter origin from rst_n, TIMESTAMP_LO, CYCLE_LO and the modulator clock, after a later reset
TESTS += top_reset_phase

# phase offset of b at a start and while running, a reset with both modulator clocks high
$(eval $(call top_test,top_modclk,top_c1_m2,$(C1M2),+test=modclk +seed=35,13000000))
TOP_FAST += top_modclk
TESTS += top_modclk

# one long-tier test on its own: make long-NAME
long-%:
	@mkdir -p $(BUILD)/log
	@$(MAKE) --no-print-directory TESTS="$*" test-$*
	@$(if $(filter $*,$(PRECISION)),$(MAKE) --no-print-directory ref-$*)

# test unit at the top level: injected pulse, step and sine against the model, the test dac looped
# into modulator a of channel 0, and the clip and instability counts
TOP_TEST_UNIT := top_test_pulse top_test_dac top_test_counters
$(eval $(call top_test,top_test_pulse,top_c2_m2,$(C2M2),+test=test_pulse +seed=60,18000000))
$(eval $(call top_test,top_test_step,top_c2_m2,$(C2M2),+test=test_step +seed=61,18000000))
$(eval $(call top_test,top_test_sine,top_c2_m2,$(C2M2),+test=test_sine +seed=62,15000000))
$(eval $(call top_test,top_test_dac,top_c2_m2,$(C2M2),+test=test_dac +dac_loop=0 +seed=63,15000000))
$(eval $(call top_test,top_test_counters,top_c2_m2,$(C2M2),+test=test_counters +seed=64,12000000))
TOP_FAST += $(TOP_TEST_UNIT)
TESTS += $(TOP_TEST_UNIT)
# the injected sine is covered by test_sine and test_sine_s256, its path into the chain by
# top_test_pulse and the sine unit at the top level by top_test_dac
TOP_LONG += top_test_step top_test_sine
LONG_TESTS += top_test_step top_test_sine

# pair loop: 300 ns and 0.5 % on band-limited noise, convergence, crossfade, instability, disagreement
PAIR_FAST := top_pair_short top_pair_low_energy
PAIR_LONG := top_pair_target_r0 top_pair_target_r1 top_pair_crossfade top_pair_unstable \
	top_pair_disagree

$(eval $(call top_test,top_pair_short,top_c1_m2,$(C1M2),+test=pair_short +seed=60,20000000))
$(eval $(call top_test,top_pair_low_energy,top_c1_m2,$(C1M2),+test=pair_low_energy +seed=61,14000000))
$(eval $(call top_test,top_pair_target_r0,top_c1_m2,$(C1M2),+test=pair_target +rate=0 +metric_shift=5 +converge_count=512 +seed=62,120000000))
$(eval $(call top_test,top_pair_target_r1,top_c1_m2,$(C1M2),+test=pair_target +rate=1 +metric_shift=5 +converge_count=512 +checks=24 +seed=63,200000000))
$(eval $(call top_test,top_pair_crossfade,top_c2_m2,$(C2M2),+test=pair_crossfade +seed=64,60000000))
$(eval $(call top_test,top_pair_unstable,top_c2_m2,$(C2M2),+test=pair_unstable +seed=65,110000000))
$(eval $(call top_test,top_pair_disagree,top_c2_m2,$(C2M2),+test=pair_disagree +seed=66,70000000))

TESTS += $(PAIR_FAST)
LONG_TESTS += $(PAIR_LONG)

# pair loop at r = 4, a skew and gain of its own on each of four channels, and a disagreement
# fallback to b decided by the modulators' health
PAIR_MORE_FAST := top_pair_rate4_short
PAIR_MORE_LONG := top_pair_target_r4 top_pair_c4 top_pair_fallback_b
# r = 4 is brought in with the quick steps, a hold of 16 ticks and a count of 32, then runs at the
# settings that the interface document gives for r = 4
PAIR_R4 := +test=pair_slow +rate=4 +minimum=1 +quick_energy_shift=4 +quick_metric_shift=3 \
	+quick_count=32 +crossfade=16 +mu_delay=14 +metric_shift=8 +update_limit=128 \
	+converge_count=16384 +settle_ticks=32 +checks=16 +spacing=8 +trace_every=4
$(eval $(call top_test,top_pair_rate4_short,top_c1_m2,$(C1M2),+test=pair_rate +rate=4 +minimum=1 +energy_shift=2 +checks=4 +ticks=2 +seed=70,26000000))
$(eval $(call top_test,top_pair_target_r4,top_c1_m2,$(C1M2),$(PAIR_R4) +seed=71,420000000))
$(eval $(call top_test,top_pair_c4,top_c4_m2,$(C4M2),+test=pair_channels +seed=72,60000000))
$(eval $(call top_test,top_pair_fallback_b,top_c2_m2,$(C2M2),+test=pair_fallback_b +seed=73,80000000))
TOP_FAST += $(PAIR_MORE_FAST)
TESTS += $(PAIR_MORE_FAST)
LONG_TESTS += $(PAIR_MORE_LONG)

# the trim on the way in, read after every pair tick, stays within 1.1 times the skew
$(eval $(call top_test,top_pair_start,top_c1_m2,$(C1M2),+test=pair_short +trim_bound=1.1 +bound_ticks=240 +seed=60,28000000))
TOP_FAST += top_pair_start
TESTS += top_pair_start

# alias bands of the fixed chain at r = 0 and r = 4, one tone per decimation stage, and the full
# channel count in a run short enough for the fast tier
CHECK_FAST := top_alias_r0 top_c128_short
CHECK_LONG := top_alias_r4
$(eval $(call top_test,top_alias_r0,top_c1_m2,$(C1M2),+test=alias +rate=0 +records=48 +seed=70,16000000))
$(eval $(call top_test,top_alias_r4,top_c2_m2,$(C2M2),+test=alias +rate=4 +records=64 +seed=71,240000000))
$(eval $(call top_test,top_c128_short,top_c128_m2,$(C128M2),+test=run +taps=256 +minimum=1 +records=4 +seed=72,3000000))
TOP_FAST += $(CHECK_FAST)
TESTS += $(CHECK_FAST)
TOP_LONG += $(CHECK_LONG)
LONG_TESTS += $(CHECK_LONG)

# PAIR_READ of channel 116 and the middle, last and first channel from the first cycle after reset,
# while the clearing sweep runs over RAMs that start random, then every channel after it
$(eval $(call top_test,top_pair_read_reset,top_c128_m2,$(C128M2),+test=pair_read_reset +seed=76,20000))
TOP_FAST += top_pair_read_reset
TESTS += top_pair_read_reset

# register and bus behaviour of the interface document: wait states, the cycle a read samples,
# the WINDOW limit, the timestamp pair, and the bank protection after a stop
REGS_FAST := top_regs_bus top_stop_bank
$(eval $(call top_test,top_regs_bus,top_c1_m2,$(C1M2),+test=regs_bus +seed=73,9000000))
$(eval $(call top_test,top_stop_bank,top_c1_m2,$(C1M2),+test=stop_bank +seed=74,30000000))
TOP_FAST += $(REGS_FAST)
TESTS += $(REGS_FAST)

# a and b place the same tone at the same instant: r = 0, no skew, the tone fitted on a alone and,
# after a is stuck, on b alone, with the trim readout within 2 ns of zero. one test per phase offset
# and pair of capture cycles (a, b)
CAPTURE_PHASES := 0 1 200 399
CAPTURE_PAIRS := 0_399 399_0 200_200
capture_a = $(word 1,$(subst _, ,$(1)))
capture_b = $(word 2,$(subst _, ,$(1)))
capture_name = top_capture_p$(1)_a$(call capture_a,$(2))_b$(call capture_b,$(2))
$(foreach p,$(CAPTURE_PHASES),$(foreach a,$(CAPTURE_PAIRS),$(eval $(call top_test,$(call capture_name,$(p),$(a)),top_c2_m2,$(C2M2),+test=capture +phase=$(p) +capture_a=$(call capture_a,$(a)) +capture_b=$(call capture_b,$(a)) +seed=80,18000000))))
CAPTURE_TESTS := $(foreach p,$(CAPTURE_PHASES),$(foreach a,$(CAPTURE_PAIRS),$(call capture_name,$(p),$(a))))
TOP_LONG += $(CAPTURE_TESTS)
LONG_TESTS += $(CAPTURE_TESTS)

# the drift per tick through the contexts, tokens, resampler and records: the servo with drift
# gains at 1 kHz pulses, +50 ppm, 0.01 ppm/s and 15 ns rms. the short run takes the 1 s defaults for
# eight pulses (d within its range) and then the defaults scaled for 1 ms (d at its upper limit in
# acquisition), the timing run the scaled defaults through lock. a group delay of just under 8 ticks
# takes the token's tick length into the records, and the modulators carry the same delay
DRIFT := +test=drift +offset_ppm=50 +drift_ppm=0.01 +jitter_ns=15
$(eval $(call top_test,top_drift_short,top_c1_m2,$(C1M2),$(DRIFT) +servo_gains=default +scaled_after=8 +grid_trace +group_delay=524287 +records=22 +drift_contexts=7 +drift_large=35 +drift_limit +seed=90,6000000))
$(eval $(call top_test,top_timing_drift_p50_r0_l64,top_c1_m2,$(C1M2),$(DRIFT) +timing +grid_trace +tone_hz=500 +group_delay=524287 +records=1600 +blocks=8 +drift_contexts=100 +drift_limit +seed=91,200000000))

# at 1 ms the drift moves a position by 3.7 ps at most within its interval (at the limit of d), a
# few hundredths of an LSB of the tone, so only a rounding now and then shows it. 4 ms pulses take it
# to 60 ps, and a 1 kHz tone at half scale shows it as 1.6 LSB. -50 ppm drives d to its lower limit
$(eval $(call top_test,top_drift_short_4ms,top_c1_m2,$(C1M2),+test=drift +offset_ppm=-50 +drift_ppm=0.01 +jitter_ns=15 +period_ms=4 +tone_hz=1000 +amplitude=0.5 +group_delay=524287 +records=26 +drift_contexts=2 +drift_limit +drift_negative +seed=92,6000000))
TOP_FAST += top_drift_short top_drift_short_4ms
TESTS += top_drift_short top_drift_short_4ms
TOP_LONG += top_timing_drift_p50_r0_l64
LONG_TESTS += top_timing_drift_p50_r0_l64

# timing target on every channel with the pair loop closed: b of each channel lags by a skew of its
# own with a gain of its own, the quick steps bring the loop in, the r = 0 defaults follow, and from
# the first locked record on every record must be the average and each channel's tone is fitted in
# blocks of 8. the tones are 500 Hz times 1 + 0.05 c
TIMING_CHANNELS := +test=timing_channels +grid_trace +jitter_ns=15 +drift_ppm=0.01 +tone_hz=500 +rate=0
TIMING_MC := top_timing_c4_p50_r0_l64 top_timing_c4_m50_r0_l64 top_timing_c16_p50_r0_l256 \
	top_timing_c16_m50_r0_l256
$(eval $(call top_test,top_timing_c4_p50_r0_l64,top_c4_m2,$(C4M2),$(TIMING_CHANNELS) +offset_ppm=50 +taps=64 +records=160 +timing_blocks=16 +seed=93,60000000))
$(eval $(call top_test,top_timing_c4_m50_r0_l64,top_c4_m2,$(C4M2),$(TIMING_CHANNELS) +offset_ppm=-50 +taps=64 +records=160 +timing_blocks=16 +seed=94,60000000))
$(eval $(call top_test,top_timing_c16_p50_r0_l256,top_c16_m2,$(C16M2),$(TIMING_CHANNELS) +offset_ppm=50 +taps=256 +records=160 +timing_blocks=16 +seed=95,60000000))
$(eval $(call top_test,top_timing_c16_m50_r0_l256,top_c16_m2,$(C16M2),$(TIMING_CHANNELS) +offset_ppm=-50 +taps=256 +records=160 +timing_blocks=16 +seed=96,60000000))
TOP_LONG += $(TIMING_MC)
LONG_TESTS += $(TIMING_MC)

# ptp mode at 1 kHz pulses: master, 1.5 us of cable with 15 ns rms each way, phy strobes into
# ptp_event_i and the host servo on the apb host; every record against the model and the tone
# phase against the ptp clock's grid and the master. the corner cases share the binaries
PTP_RUN := +test=ptp_run +drift_ppm=0.01 +rate=0 +taps=64 +timing_blocks=8
$(eval $(call top_test,top_ptp_run_c1,top_c1_m2,$(C1M2),$(PTP_RUN) +records=400 +master_blocks=24 +offset_ppm=50 +seed=100,60000000))
$(eval $(call top_test,top_ptp_run_c2,top_c2_m2,$(C2M2),$(PTP_RUN) +records=200 +master_blocks=8 +offset_ppm=-50 +seed=101,34000000))
$(eval $(call top_test,top_ptp_steps,top_c1_m2,$(C1M2),+test=ptp_steps +offset_ppm=20 +seed=102,36000000))
$(eval $(call top_test,top_ptp_period,top_c1_m2,$(C1M2),+test=ptp_period +offset_ppm=-20 +records=6 +seed=103,45000000))
$(eval $(call top_test,top_ptp_refusals,top_c1_m2,$(C1M2),+test=ptp_refusals +offset_ppm=10 +seed=104,14000000))
$(eval $(call top_test,top_ptp_capture,top_c1_m2,$(C1M2),+test=ptp_capture +offset_ppm=-10 +seed=105,14000000))
$(eval $(call top_test,top_ptp_reset,top_c1_m2,$(C1M2),+test=ptp_reset +offset_ppm=30 +seed=106,18000000))
$(eval $(call top_test,top_ptp_gps_late,top_c1_m2,$(C1M2),+test=ptp_gps_late +seed=107,2000000))
$(eval $(call top_test,top_ptp_drop,top_c1_m2,$(C1M2),+test=ptp_drop +seed=108,8000000))
$(eval $(call top_test,top_ptp_stale,top_c1_m2,$(C1M2),+test=ptp_stale +seed=109,8000000))
$(eval $(call top_test,top_ptp_source_pulse,top_c1_m2,$(C1M2),+test=ptp_source_pulse +seed=110,8000000))
PTP_TOP_FAST := top_ptp_gps_late top_ptp_refusals top_ptp_drop top_ptp_stale top_ptp_source_pulse
PTP_TOP_LONG := top_ptp_run_c1 top_ptp_run_c2 top_ptp_steps top_ptp_period top_ptp_capture top_ptp_reset
TOP_FAST += $(PTP_TOP_FAST)
TESTS += $(PTP_TOP_FAST)
TOP_LONG += $(PTP_TOP_LONG)
LONG_TESTS += $(PTP_TOP_LONG)
