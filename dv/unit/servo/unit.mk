# servo, fed with pulse events from an oscillator and gps model at 1 s pulses
SERVO_SRC := rtl/btm_pkg.sv rtl/btm_servo_alu.sv rtl/btm_servo.sv dv/checkers/btm_servo_chk.sv \
	dv/unit/servo/btm_servo_ref_pkg.sv dv/unit/servo/tb_btm_servo.sv

TESTS += servo_noise
servo_noise_TOP := tb_btm_servo
servo_noise_SRC := $(SERVO_SRC)
servo_noise_BUILD := servo
servo_noise_ARGS := +test=noise +hours=4 +seed=11
servo_noise_CYCLES := 31000000

TESTS += servo_dropouts
servo_dropouts_TOP := tb_btm_servo
servo_dropouts_SRC := $(SERVO_SRC)
servo_dropouts_BUILD := servo
servo_dropouts_ARGS := +test=dropouts +hours=4 +seed=21
servo_dropouts_CYCLES := 21000000

TESTS += servo_return
servo_return_TOP := tb_btm_servo
servo_return_SRC := $(SERVO_SRC)
servo_return_BUILD := servo
servo_return_ARGS := +test=return
servo_return_CYCLES := 1200000

TESTS += servo_drift_stop
servo_drift_stop_TOP := tb_btm_servo
servo_drift_stop_SRC := $(SERVO_SRC)
servo_drift_stop_BUILD := servo
servo_drift_stop_ARGS := +test=drift_stop
servo_drift_stop_CYCLES := 1200000

TESTS += servo_onset
servo_onset_TOP := tb_btm_servo
servo_onset_SRC := $(SERVO_SRC)
servo_onset_BUILD := servo
servo_onset_ARGS := +test=onset
servo_onset_CYCLES := 71000000

# the constant 0.01 ppm/s drift carries the offset past the 100 us window within 4 h, see timebase.rst
KNOWN_FAIL += servo_noise servo_dropouts
