PAIR_RTL := rtl/btm_pkg.sv rtl/btm_pair_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv \
	rtl/btm_ram_1r1w.sv rtl/btm_pair_fifo.sv rtl/btm_pair_recip.sv rtl/btm_pair_lms_mult.sv \
	rtl/btm_pair_lms.sv rtl/btm_pair_combiner_mix.sv rtl/btm_pair_combiner.sv rtl/btm_pair.sv \
	dv/checkers/btm_pair_chk.sv dv/checkers/btm_pair_lms_chk.sv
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

# estimator: bench signal model, resampler stand-in with the loop latency, bit-exact model
PAIR_LMS_SRC := $(PAIR_RTL) dv/unit/pair/btm_pair_model_pkg.sv \
	dv/unit/pair/btm_pair_lms_model_pkg.sv dv/unit/pair/tb_btm_pair_lms.sv

TESTS += pair_lms_converge
pair_lms_converge_CYCLES := 750000
pair_lms_converge_TOP := tb_btm_pair_lms
pair_lms_converge_SRC := $(PAIR_LMS_SRC)
pair_lms_converge_BUILD := pair_lms
pair_lms_converge_PARAMS := -GNumChannels=2
pair_lms_converge_ARGS := +test=converge +seed=11 +max_cycles=$(pair_lms_converge_CYCLES)

# slowest rate: the trim step carries the 2^r shift, and a sample is 16 times longer, so the delay
# step is 2^-14 to keep the trim noise within the target, and the update limit scales with it. the
# limit is then about three standard deviations of the smoothed step, so a count of 32,768 is often
# broken by noise, and 16,384 is used
TESTS += pair_lms_rate4
pair_lms_rate4_CYCLES := 15300000
pair_lms_rate4_TOP := tb_btm_pair_lms
pair_lms_rate4_SRC := $(PAIR_LMS_SRC)
pair_lms_rate4_BUILD := pair_lms
pair_lms_rate4_ARGS := +test=converge +seed=12 +rate=4 +mu_delay=14 +update_limit=128 +metric_shift=8 \
	+converge_count=16384 \
	+settle_ticks=100000 +max_cycles=$(pair_lms_rate4_CYCLES)

# start-up and restart: the trim must not pass the skew by more than a tenth
TESTS += pair_lms_startup
pair_lms_startup_CYCLES := 900000
pair_lms_startup_TOP := tb_btm_pair_lms
pair_lms_startup_SRC := $(PAIR_LMS_SRC)
pair_lms_startup_BUILD := pair_lms
pair_lms_startup_ARGS := +test=startup +seed=24 +settle_ticks=2000 +max_cycles=$(pair_lms_startup_CYCLES)

TESTS += pair_lms_startup_rate4
pair_lms_startup_rate4_CYCLES := 21200000
pair_lms_startup_rate4_TOP := tb_btm_pair_lms
pair_lms_startup_rate4_SRC := $(PAIR_LMS_SRC)
pair_lms_startup_rate4_BUILD := pair_lms
pair_lms_startup_rate4_ARGS := +test=startup +seed=25 +rate=4 +mu_delay=14 +update_limit=128 \
	+metric_shift=8 +converge_count=16384 +settle_ticks=100000 +restart_ticks=40000 \
	+max_cycles=$(pair_lms_startup_rate4_CYCLES)

# twice the H6 delay between the resampler and the estimator
TESTS += pair_lms_latency
pair_lms_latency_CYCLES := 750000
pair_lms_latency_TOP := tb_btm_pair_lms
pair_lms_latency_SRC := $(PAIR_LMS_SRC)
pair_lms_latency_BUILD := pair_lms
pair_lms_latency_ARGS := +test=converge +seed=13 +latency=16 +max_cycles=$(pair_lms_latency_CYCLES)

TESTS += pair_lms_low_energy
pair_lms_low_energy_CYCLES := 800000
pair_lms_low_energy_TOP := tb_btm_pair_lms
pair_lms_low_energy_SRC := $(PAIR_LMS_SRC)
pair_lms_low_energy_BUILD := pair_lms
pair_lms_low_energy_ARGS := +test=low_energy +seed=14 +max_cycles=$(pair_lms_low_energy_CYCLES)

# one modulator unstable while its trim converges
TESTS += pair_lms_unstable
pair_lms_unstable_CYCLES := 1100000
pair_lms_unstable_TOP := tb_btm_pair_lms
pair_lms_unstable_SRC := $(PAIR_LMS_SRC)
pair_lms_unstable_BUILD := pair_lms
pair_lms_unstable_ARGS := +test=unstable +seed=15 +max_cycles=$(pair_lms_unstable_CYCLES)

TESTS += pair_lms_limits
pair_lms_limits_CYCLES := 600000
pair_lms_limits_TOP := tb_btm_pair_lms
pair_lms_limits_SRC := $(PAIR_LMS_SRC)
pair_lms_limits_BUILD := pair_lms
pair_lms_limits_ARGS := +test=limits +seed=16 +max_cycles=$(pair_lms_limits_CYCLES)

# three channels: stop and start, and a reset in the middle of a tick
TESTS += pair_lms_restart
pair_lms_restart_CYCLES := 1250000
pair_lms_restart_TOP := tb_btm_pair_lms
pair_lms_restart_SRC := $(PAIR_LMS_SRC)
pair_lms_restart_BUILD := pair_lms_c3
pair_lms_restart_PARAMS := -GNumChannels=3
pair_lms_restart_ARGS := +test=restart +seed=17 +max_cycles=$(pair_lms_restart_CYCLES)

# ticks back to back, readouts every 50 ticks, so every tick meets the estimator's hold
TESTS += pair_lms_back_to_back
pair_lms_back_to_back_CYCLES := 600000
pair_lms_back_to_back_TOP := tb_btm_pair_lms
pair_lms_back_to_back_SRC := $(PAIR_LMS_SRC)
pair_lms_back_to_back_BUILD := pair_lms_c3
pair_lms_back_to_back_ARGS := +test=converge +seed=18 +check_every=50 +max_cycles=$(pair_lms_back_to_back_CYCLES)

TESTS += pair_lms_c1
pair_lms_c1_CYCLES := 400000
pair_lms_c1_TOP := tb_btm_pair_lms
pair_lms_c1_SRC := $(PAIR_LMS_SRC)
pair_lms_c1_BUILD := pair_lms_c1
pair_lms_c1_PARAMS := -GNumChannels=1
pair_lms_c1_ARGS := +test=converge +seed=19 +check_every=20 +max_cycles=$(pair_lms_c1_CYCLES)

# random input gaps and output backpressure
TESTS += pair_lms_backpressure
pair_lms_backpressure_CYCLES := 1500000
pair_lms_backpressure_TOP := tb_btm_pair_lms
pair_lms_backpressure_SRC := $(PAIR_LMS_SRC)
pair_lms_backpressure_BUILD := pair_lms_c3
pair_lms_backpressure_ARGS := +test=converge +seed=20 +ready_pct=60 +gap_pct=20 +check_every=7 \
	+max_cycles=$(pair_lms_backpressure_CYCLES)

# eight channels back to back, so loop write-backs meet the reads of later pairs
TESTS += pair_lms_c8
pair_lms_c8_CYCLES := 600000
pair_lms_c8_TOP := tb_btm_pair_lms
pair_lms_c8_SRC := $(PAIR_LMS_SRC)
pair_lms_c8_BUILD := pair_lms_c8
pair_lms_c8_PARAMS := -GNumChannels=8
pair_lms_c8_ARGS := +test=converge +seed=21 +check_every=25 +max_cycles=$(pair_lms_c8_CYCLES)

# trim reads always at the largest lead the publication allows
TESTS += pair_lms_lead
pair_lms_lead_CYCLES := 1000000
pair_lms_lead_TOP := tb_btm_pair_lms
pair_lms_lead_SRC := $(PAIR_LMS_SRC)
pair_lms_lead_BUILD := pair_lms_c3
pair_lms_lead_ARGS := +test=converge +seed=22 +lead=15 +max_cycles=$(pair_lms_lead_CYCLES)

# generation and rate changes inside a run, off the block boundaries
TESTS += pair_lms_generation
pair_lms_generation_CYCLES := 800000
pair_lms_generation_TOP := tb_btm_pair_lms
pair_lms_generation_SRC := $(PAIR_LMS_SRC)
pair_lms_generation_BUILD := pair_lms
pair_lms_generation_ARGS := +test=generation +seed=23 +max_cycles=$(pair_lms_generation_CYCLES)

# trim reads in the cycle that publishes their block, at lead 0 and into the next block
TESTS += pair_lms_read_at_publish
pair_lms_read_at_publish_CYCLES := 200000
pair_lms_read_at_publish_TOP := tb_btm_pair_lms
pair_lms_read_at_publish_SRC := $(PAIR_LMS_SRC)
pair_lms_read_at_publish_BUILD := pair_lms
pair_lms_read_at_publish_ARGS := +test=read_at_publish +seed=26 \
	+max_cycles=$(pair_lms_read_at_publish_CYCLES)

# full size: 128 channels, 256 streams
TESTS += pair_lms_s256
pair_lms_s256_CYCLES := 6000000
pair_lms_s256_TOP := tb_btm_pair_lms
pair_lms_s256_SRC := $(PAIR_LMS_SRC)
pair_lms_s256_BUILD := pair_lms_s256
pair_lms_s256_PARAMS := -GNumChannels=128
pair_lms_s256_ARGS := +test=converge +seed=27 +check_every=25 +max_cycles=$(pair_lms_s256_CYCLES)

# readouts issued from the first cycle of the clearing sweep, after power-up, a start and a reset
TESTS += pair_lms_sweep_readout
pair_lms_sweep_readout_CYCLES := 400000
pair_lms_sweep_readout_TOP := tb_btm_pair_lms
pair_lms_sweep_readout_SRC := $(PAIR_LMS_SRC)
pair_lms_sweep_readout_BUILD := pair_lms_c8
pair_lms_sweep_readout_PARAMS := -GNumChannels=8
pair_lms_sweep_readout_ARGS := +test=sweep_readout +seed=28 +settle_ticks=300 \
	+max_cycles=$(pair_lms_sweep_readout_CYCLES)

TESTS += pair_lms_sweep_readout_c128
pair_lms_sweep_readout_c128_CYCLES := 700000
pair_lms_sweep_readout_c128_TOP := tb_btm_pair_lms
pair_lms_sweep_readout_c128_SRC := $(PAIR_LMS_SRC)
pair_lms_sweep_readout_c128_BUILD := pair_lms_s256
pair_lms_sweep_readout_c128_PARAMS := -GNumChannels=128
pair_lms_sweep_readout_c128_ARGS := +test=sweep_readout +seed=29 +settle_ticks=200 +check_every=25 \
	+max_cycles=$(pair_lms_sweep_readout_c128_CYCLES)
