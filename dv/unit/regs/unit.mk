# register unit tests, one testbench selected by +test=; the cycle budgets are about twice
# the measured length and also arm the testbench watchdog
regs_reset_values_CYCLES := 5000
regs_apb_protocol_CYCLES := 1000
regs_apb_random_CYCLES := 35000
regs_pslverr_CYCLES := 35000
regs_coef_CYCLES := 40000
regs_apply_CYCLES := 3000
regs_irq_CYCLES := 2000
regs_reset_traffic_CYCLES := 13000
regs_servo_CYCLES := 8000
regs_group_delay_CYCLES := 8000
regs_prototype_CYCLES := 60000
regs_stop_bank_CYCLES := 20000
regs_time_CYCLES := 2000
regs_ptp_access_CYCLES := 4500
regs_ptp_refused_CYCLES := 1000
regs_ptp_time_CYCLES := 2500
regs_ptp_capture_CYCLES := 1200
regs_ptp_events_CYCLES := 500
regs_ptp_status_CYCLES := 1200
regs_ptp_apply_CYCLES := 1000
regs_ptp_stale_CYCLES := 1400
regs_ptp_source_CYCLES := 1000

REGS_SRC := rtl/btm_pkg.sv rtl/btm_ptp_pkg.sv rtl/btm_pair_pkg.sv rtl/btm_regs_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_1r1w.sv \
	rtl/btm_regs_crc.sv rtl/btm_regs_decode.sv rtl/btm_regs_apb.sv rtl/btm_regs_counter.sv rtl/btm_regs_events.sv rtl/btm_regs_apply.sv \
	rtl/btm_regs_coef.sv rtl/btm_regs_group_delay.sv rtl/btm_regs_chain.sv \
	rtl/btm_regs_servo.sv rtl/btm_regs_shadow.sv rtl/btm_regs_time.sv rtl/btm_regs_ptp.sv rtl/btm_regs.sv \
	dv/checkers/btm_apb_chk.sv dv/checkers/btm_regs_chk.sv dv/unit/regs/tb_btm_regs.sv

REGS_TESTS := reset_values apb_protocol apb_random pslverr coef apply irq reset_traffic servo \
	group_delay prototype stop_bank time ptp_access ptp_refused ptp_time ptp_capture ptp_events \
	ptp_status ptp_apply ptp_stale ptp_source

# Verilator inlines the bench's tasks into one coroutine of about 15 MB of C++, which takes gcc
# minutes at -O1 and a minute at -O0; the runs are short, so the bench is compiled at -O0
REGS_CFLAGS := -O0

define regs_test
TESTS += regs_$(1)
regs_$(1)_TOP := tb_btm_regs
regs_$(1)_SRC := $$(REGS_SRC)
regs_$(1)_BUILD := regs_c4
regs_$(1)_PARAMS := -GNumChannels=4 -GNumModulators=2 -GMaxTaps=256
regs_$(1)_CFLAGS := $$(REGS_CFLAGS)
regs_$(1)_ARGS := +test=$(1) +cycles=$$(regs_$(1)_CYCLES)
endef
$(foreach t,$(REGS_TESTS),$(eval $(call regs_test,$(t))))

# small build: odd channel count, one modulator, shortest filter
define regs_small_test
TESTS += regs_small_$(1)
regs_small_$(1)_TOP := tb_btm_regs
regs_small_$(1)_SRC := $$(REGS_SRC)
regs_small_$(1)_BUILD := regs_c3
regs_small_$(1)_PARAMS := -GNumChannels=3 -GNumModulators=1 -GMaxTaps=64
regs_small_$(1)_CFLAGS := $$(REGS_CFLAGS)
regs_small_$(1)_ARGS := +test=$(1) +cycles=$$(regs_$(1)_CYCLES)
endef
$(foreach t,reset_values apb_random pslverr apply group_delay,$(eval $(call regs_small_test,$(t))))

