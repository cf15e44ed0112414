# resampler, C = 2 and M = 2 unless given, cycle budgets in the NAME_CYCLES notes
RESAMPLER_SRC := rtl/btm_pkg.sv rtl/btm_resampler_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv \
	rtl/btm_ram_1r1w.sv rtl/btm_hb_fifo.sv rtl/btm_resampler_history.sv rtl/btm_resampler_position.sv \
	rtl/btm_resampler_mac.sv rtl/btm_resampler.sv dv/checkers/btm_resampler_chk.sv \
	dv/unit/resampler/tb_btm_resampler.sv

# ratio 1 + 50 ppm then 1 - 50 ppm, random inputs, outputs consume 0, 1 or 2 inputs
TESTS += resampler_ratio
resampler_ratio_TOP := tb_btm_resampler
resampler_ratio_SRC := $(RESAMPLER_SRC)
resampler_ratio_BUILD := resampler_c2m2
resampler_ratio_PARAMS := -GNumChannels=2 -GNumModulators=2
resampler_ratio_CYCLES := 400000
resampler_ratio_ARGS := +test=ratio +seed=1 +cycle_limit=$(resampler_ratio_CYCLES)

# tones, a forward step, a step back within the history and one beyond it
TESTS += resampler_steps
resampler_steps_TOP := tb_btm_resampler
resampler_steps_SRC := $(RESAMPLER_SRC)
resampler_steps_BUILD := resampler_c2m2
resampler_steps_CYCLES := 200000
resampler_steps_ARGS := +test=steps +seed=2 +tones +cycle_limit=$(resampler_steps_CYCLES)

# steps back of 14.6, 15.5 and 16.4 inputs, windows at the edge of the 31 held inputs
TESTS += resampler_held
resampler_held_TOP := tb_btm_resampler
resampler_held_SRC := $(RESAMPLER_SRC)
resampler_held_BUILD := resampler_c2m2
resampler_held_CYCLES := 200000
resampler_held_ARGS := +test=held +seed=10 +tones +cycle_limit=$(resampler_held_CYCLES)

# group delays 0 to 0x07FFFF, B phase offset 399, trims up to 2^26 at r = 1
TESTS += resampler_delays
resampler_delays_TOP := tb_btm_resampler
resampler_delays_SRC := $(RESAMPLER_SRC)
resampler_delays_BUILD := resampler_c2m2
resampler_delays_CYCLES := 200000
resampler_delays_ARGS := +test=delays +seed=3 +trim_max=67108864 +cycle_limit=$(resampler_delays_CYCLES)

# three generations with re-base, rates 0, 2 and 1, catch-up paced by the framer, gen_done
TESTS += resampler_generation
resampler_generation_TOP := tb_btm_resampler
resampler_generation_SRC := $(RESAMPLER_SRC)
resampler_generation_BUILD := resampler_c2m2
resampler_generation_CYCLES := 400000
resampler_generation_ARGS := +test=generation +seed=4 +pace_pct=40 +trim_max=1000000 \
	+cycle_limit=$(resampler_generation_CYCLES)

# output backpressure of 70 % and catch-up pacing
TESTS += resampler_backpressure
resampler_backpressure_TOP := tb_btm_resampler
resampler_backpressure_SRC := $(RESAMPLER_SRC)
resampler_backpressure_BUILD := resampler_c2m2
resampler_backpressure_CYCLES := 400000
resampler_backpressure_ARGS := +test=ratio +seed=5 +ready_pct=30 +pace_pct=50 +tones \
	+cycle_limit=$(resampler_backpressure_CYCLES)

# reset in mid-traffic, then a fresh start
TESTS += resampler_reset
resampler_reset_TOP := tb_btm_resampler
resampler_reset_SRC := $(RESAMPLER_SRC)
resampler_reset_BUILD := resampler_c2m2
resampler_reset_CYCLES := 300000
resampler_reset_ARGS := +test=reset +seed=6 +ready_pct=80 +cycle_limit=$(resampler_reset_CYCLES)

# a stop and a new start on the same generation bit, first tokens offered before the start period
TESTS += resampler_restart
resampler_restart_TOP := tb_btm_resampler
resampler_restart_SRC := $(RESAMPLER_SRC)
resampler_restart_BUILD := resampler_c2m2
resampler_restart_CYCLES := 300000
resampler_restart_ARGS := +test=restart +seed=8 +pace_pct=30 +ready_pct=90 +trim_max=1000000 \
	+cycle_limit=$(resampler_restart_CYCLES)

# three channels, one modulator: stream numbering and channel reads without B
TESTS += resampler_c3m1
resampler_c3m1_TOP := tb_btm_resampler
resampler_c3m1_SRC := $(RESAMPLER_SRC)
resampler_c3m1_BUILD := resampler_c3m1
resampler_c3m1_PARAMS := -GNumChannels=3 -GNumModulators=1
resampler_c3m1_CYCLES := 300000
resampler_c3m1_ARGS := +test=generation +seed=7 +pace_pct=20 +cycle_limit=$(resampler_c3m1_CYCLES)

# the restart case with one modulator per channel
TESTS += resampler_restart_c3m1
resampler_restart_c3m1_TOP := tb_btm_resampler
resampler_restart_c3m1_SRC := $(RESAMPLER_SRC)
resampler_restart_c3m1_BUILD := resampler_c3m1
resampler_restart_c3m1_CYCLES := 300000
resampler_restart_c3m1_ARGS := +test=restart +seed=9 +pace_pct=30 +ready_pct=80 \
	+cycle_limit=$(resampler_restart_c3m1_CYCLES)

# a stop and a new start whose start period equals the previous one modulo 2^32
TESTS += resampler_wrap
resampler_wrap_TOP := tb_btm_resampler
resampler_wrap_SRC := $(RESAMPLER_SRC)
resampler_wrap_BUILD := resampler_c2m2
resampler_wrap_CYCLES := 300000
resampler_wrap_ARGS := +test=wrap +seed=11 +pace_pct=30 +ready_pct=90 +trim_max=1000000 \
	+cycle_limit=$(resampler_wrap_CYCLES)
