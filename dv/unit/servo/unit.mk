# servo, fed with pulse events from an oscillator and gps model at 1 s pulses
SERVO_SRC := rtl/btm_pkg.sv rtl/btm_ptp_pkg.sv rtl/btm_servo_pkg.sv rtl/btm_servo_divider.sv rtl/btm_servo_alu.sv rtl/btm_servo_inbox.sv \
	rtl/btm_servo_operands.sv rtl/btm_servo_sequencer.sv rtl/btm_servo.sv dv/checkers/btm_servo_chk.sv \
	dv/unit/servo/btm_servo_ref_pkg.sv dv/unit/servo/tb_btm_servo.sv

TESTS += servo_noise
servo_noise_TOP := tb_btm_servo
servo_noise_SRC := $(SERVO_SRC)
servo_noise_BUILD := servo
servo_noise_ARGS := +test=noise +seeds=3 +seed=11
servo_noise_CYCLES := 63000000

TESTS += servo_dropouts
servo_dropouts_TOP := tb_btm_servo
servo_dropouts_SRC := $(SERVO_SRC)
servo_dropouts_BUILD := servo
servo_dropouts_ARGS := +test=dropouts +seeds=3 +seed=21
servo_dropouts_CYCLES := 63000000

TESTS += servo_return
servo_return_TOP := tb_btm_servo
servo_return_SRC := $(SERVO_SRC)
servo_return_BUILD := servo
servo_return_ARGS := +test=return
servo_return_CYCLES := 1900000

TESTS += servo_late_return
servo_late_return_TOP := tb_btm_servo
servo_late_return_SRC := $(SERVO_SRC)
servo_late_return_BUILD := servo
servo_late_return_ARGS := +test=late_return
servo_late_return_CYCLES := 1900000

TESTS += servo_drift_stop
servo_drift_stop_TOP := tb_btm_servo
servo_drift_stop_SRC := $(SERVO_SRC)
servo_drift_stop_BUILD := servo
servo_drift_stop_ARGS := +test=drift_stop
servo_drift_stop_CYCLES := 1600000

TESTS += servo_onset
servo_onset_TOP := tb_btm_servo
servo_onset_SRC := $(SERVO_SRC)
servo_onset_BUILD := servo
servo_onset_ARGS := +test=onset
servo_onset_CYCLES := 30000000

# mean grid error across the interval at +50 and -50 ppm with 0.01 ppm/s inwards, 4,000 pulses each
TESTS += servo_bow
servo_bow_TOP := tb_btm_servo
servo_bow_SRC := $(SERVO_SRC)
servo_bow_BUILD := servo
servo_bow_ARGS := +test=bow +seed=31
servo_bow_CYCLES := 6000000

# pulse period changes while locked, 1 s to 0.5 s and back, and the drift per tick at its limits
TESTS += servo_period
servo_period_TOP := tb_btm_servo
servo_period_SRC := $(SERVO_SRC)
servo_period_BUILD := servo
servo_period_ARGS := +test=period
servo_period_CYCLES := 2600000

TESTS += servo_drift_limit
servo_drift_limit_TOP := tb_btm_servo
servo_drift_limit_SRC := $(SERVO_SRC)
servo_drift_limit_BUILD := servo
servo_drift_limit_ARGS := +test=drift_limit
servo_drift_limit_CYCLES := 300000

# 1 kHz pulses with the top-level gains (register values as the host writes them)
TESTS += servo_khz
servo_khz_TOP := tb_btm_servo
servo_khz_SRC := $(SERVO_SRC)
servo_khz_BUILD := servo
servo_khz_ARGS := +test=khz +pulse_ms=1 +seeds=2 +seed=1 +track_phase=0013B852 +track_freq=001CF5C3 \
	+track_drift=0 +acq_phase=00118F5C +acq_freq=0018A3D7 +acq_drift=0 +settle_limit=0FBA8827 \
	+settle_count=10 +lock_count=20
servo_khz_CYCLES := 29000000


# the three timing-share runs on eight seeds each, long tier: the onset from seed 41 (servo_onset's
# own), noise and dropouts one seed a run from 11 and 21 (servo_noise and servo_dropouts run three)
SERVO_ONSET_SEEDS := 41 42 43 44 45 46 47 48
SERVO_NOISE_SEEDS := 11 12 13 14 15 16 17 18
SERVO_DROPOUT_SEEDS := 21 22 23 24 25 26 27 28
define servo_seed_test
TESTS += servo_$(1)_s$(2)
servo_$(1)_s$(2)_TOP := tb_btm_servo
servo_$(1)_s$(2)_SRC := $$(SERVO_SRC)
servo_$(1)_s$(2)_BUILD := servo
servo_$(1)_s$(2)_ARGS := +test=$(1) +seeds=1 +seed=$(2)
servo_$(1)_s$(2)_CYCLES := $(3)
SERVO_SEED_TESTS += servo_$(1)_s$(2)
endef
SERVO_SEED_TESTS :=
$(foreach s,$(SERVO_ONSET_SEEDS),$(eval $(call servo_seed_test,onset,$(s),30000000)))
$(foreach s,$(SERVO_NOISE_SEEDS),$(eval $(call servo_seed_test,noise,$(s),21000000)))
$(foreach s,$(SERVO_DROPOUT_SEEDS),$(eval $(call servo_seed_test,dropouts,$(s),21000000)))
