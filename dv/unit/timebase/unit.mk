# time base front end, cycle budgets in the NAME_CYCLES notes
TIMEBASE_SRC := rtl/btm_pkg.sv rtl/btm_ptp_pkg.sv rtl/btm_sync.sv rtl/btm_cycle_counter.sv rtl/btm_pulse_frontend.sv \
	rtl/btm_pulse_tracker.sv rtl/btm_servo_pkg.sv rtl/btm_servo_divider.sv rtl/btm_servo_alu.sv rtl/btm_servo_inbox.sv \
	rtl/btm_servo_operands.sv rtl/btm_servo_sequencer.sv rtl/btm_servo.sv rtl/btm_timebase.sv \
	dv/checkers/btm_timebase_chk.sv dv/checkers/btm_servo_chk.sv \
	dv/unit/timebase/tb_btm_timebase.sv dv/unit/timebase/tb_btm_timebase_cases.svh

TESTS += timebase_timestamp
timebase_timestamp_TOP := tb_btm_timebase
timebase_timestamp_SRC := $(TIMEBASE_SRC)
timebase_timestamp_BUILD := timebase
timebase_timestamp_ARGS := +test=timestamp +seed=1
timebase_timestamp_CYCLES := 7000000

TESTS += timebase_window
timebase_window_TOP := tb_btm_timebase
timebase_window_SRC := $(TIMEBASE_SRC)
timebase_window_BUILD := timebase
timebase_window_ARGS := +test=window +seed=2
timebase_window_CYCLES := 6000000

TESTS += timebase_glitch
timebase_glitch_TOP := tb_btm_timebase
timebase_glitch_SRC := $(TIMEBASE_SRC)
timebase_glitch_BUILD := timebase
timebase_glitch_ARGS := +test=glitch +seed=3
timebase_glitch_CYCLES := 4500000

TESTS += timebase_missing
timebase_missing_TOP := tb_btm_timebase
timebase_missing_SRC := $(TIMEBASE_SRC)
timebase_missing_BUILD := timebase
timebase_missing_ARGS := +test=missing +seed=4
timebase_missing_CYCLES := 4500000

TESTS += timebase_holdover
timebase_holdover_TOP := tb_btm_timebase
timebase_holdover_SRC := $(TIMEBASE_SRC)
timebase_holdover_BUILD := timebase
timebase_holdover_ARGS := +test=holdover +seed=5
timebase_holdover_CYCLES := 8000000

TESTS += timebase_labels
timebase_labels_TOP := tb_btm_timebase
timebase_labels_SRC := $(TIMEBASE_SRC)
timebase_labels_BUILD := timebase
timebase_labels_ARGS := +test=labels +seed=6
timebase_labels_CYCLES := 4200000

TESTS += timebase_reset
timebase_reset_TOP := tb_btm_timebase
timebase_reset_SRC := $(TIMEBASE_SRC)
timebase_reset_BUILD := timebase
timebase_reset_ARGS := +test=reset +seed=7
timebase_reset_CYCLES := 2600000

TESTS += timebase_wrap
timebase_wrap_TOP := tb_btm_timebase
timebase_wrap_SRC := $(TIMEBASE_SRC)
timebase_wrap_BUILD := timebase_wrap
timebase_wrap_PARAMS := -GWrapLead=3000
timebase_wrap_ARGS := +test=wrap +seed=8
timebase_wrap_CYCLES := 2000000

TESTS += timebase_return
timebase_return_TOP := tb_btm_timebase
timebase_return_SRC := $(TIMEBASE_SRC)
timebase_return_BUILD := timebase
timebase_return_ARGS := +test=return +seed=9
timebase_return_CYCLES := 10000000

TESTS += timebase_servo_glitch
timebase_servo_glitch_TOP := tb_btm_timebase
timebase_servo_glitch_SRC := $(TIMEBASE_SRC)
timebase_servo_glitch_BUILD := timebase
timebase_servo_glitch_ARGS := +test=servo_glitch +seed=10
timebase_servo_glitch_CYCLES := 34000000

TESTS += timebase_servo_return
timebase_servo_return_TOP := tb_btm_timebase
timebase_servo_return_SRC := $(TIMEBASE_SRC)
timebase_servo_return_BUILD := timebase
timebase_servo_return_ARGS := +test=servo_return +seed=11
timebase_servo_return_CYCLES := 68000000

TESTS += timebase_servo_missed
timebase_servo_missed_TOP := tb_btm_timebase
timebase_servo_missed_SRC := $(TIMEBASE_SRC)
timebase_servo_missed_BUILD := timebase
timebase_servo_missed_ARGS := +test=servo_missed +seed=12
timebase_servo_missed_CYCLES := 26000000
