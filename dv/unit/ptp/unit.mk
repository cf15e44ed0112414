# ptp clock, capture fifo and pulse generator against the model in dv/model; the budget is the
# watchdog limit, about 1.3 times the cycles a run takes
PTP_SRC := rtl/btm_pkg.sv rtl/btm_ptp_pkg.sv $(filter-out rtl/btm_ptp_pkg.sv,$(wildcard rtl/btm_ptp*.sv)) \
	rtl/btm_sync.sv $(wildcard dv/checkers/btm_ptp_chk.sv) dv/model/btm_ptp_model.svh \
	dv/unit/ptp/tb_btm_ptp.sv dv/unit/ptp/tb_btm_ptp_cases.svh

# name, seed, budget and, when the case is shared, the plusargs that select it
define ptp_test
TESTS += ptp_$(1)
ptp_$(1)_TOP := tb_btm_ptp
ptp_$(1)_SRC := $$(PTP_SRC)
ptp_$(1)_BUILD := ptp
ptp_$(1)_ARGS := $(or $(4),+test=$(1)) +seed=$(2) +budget=$(3)
ptp_$(1)_CYCLES := $(3)
endef

$(eval $(call ptp_test,rollover,1,12000))
$(eval $(call ptp_test,epoch,2,260000))
$(eval $(call ptp_test,set,3,5000))
$(eval $(call ptp_test,step_second,4,20000))
$(eval $(call ptp_test,step_period,5,520000))
$(eval $(call ptp_test,addend,6,36000))
$(eval $(call ptp_test,adjust_edge,7,320000))
$(eval $(call ptp_test,latch,8,5000))
$(eval $(call ptp_test,capture,9,7000))
$(eval $(call ptp_test,fifo,10,5000))
$(eval $(call ptp_test,pop,11,2000))
$(eval $(call ptp_test,pulse_short,12,3000000))
$(eval $(call ptp_test,pulse_long,13,70000))
$(eval $(call ptp_test,period,14,520000))
$(eval $(call ptp_test,reset,15,520000))
$(eval $(call ptp_test,random,16,180000))
$(eval $(call ptp_test,shadow,17,8000))

# edges faster than the host pops and pops in any cycle, so that writes meet pops in a full fifo
$(eval $(call ptp_test,random_dense,18,180000,+test=random +dense))
