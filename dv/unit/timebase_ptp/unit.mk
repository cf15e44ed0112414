# ptp mode of the time base at 1 s pulses: btm_ptp and btm_timebase against the ptp clock model and the
# ptp context model, with the network and host models of dv/model; cycle budgets in the NAME_CYCLES notes
TIMEBASE_PTP_SRC = $(RTL_SRC) $(wildcard dv/checkers/btm_ptp_chk.sv) dv/checkers/btm_timebase_chk.sv \
	dv/checkers/btm_servo_chk.sv dv/tb/btm_tb_if.sv dv/tb/btm_tb_pkg.sv dv/model/btm_model_pkg.sv dv/model/btm_ptp_model.svh \
	dv/model/btm_ptp_net_model.svh dv/model/btm_ptp_grid_model.svh dv/model/btm_grid_model.svh \
	dv/unit/timebase_ptp/tb_btm_timebase_ptp.sv dv/unit/timebase_ptp/tb_btm_timebase_ptp_cases.svh

define timebase_ptp_test
TESTS += timebase_ptp_$(1)
timebase_ptp_$(1)_TOP := tb_btm_timebase_ptp
timebase_ptp_$(1)_SRC := $$(TIMEBASE_PTP_SRC)
timebase_ptp_$(1)_BUILD := timebase_ptp
timebase_ptp_$(1)_ARGS := +test=$(1) +budget=$(2) $(3)
timebase_ptp_$(1)_CYCLES := $(2)
endef

$(eval $(call timebase_ptp_test,ppm,16000000,+seed=1 +intervals=60 +lose_every=11))
$(eval $(call timebase_ptp_test,addend,6000000,))
$(eval $(call timebase_ptp_test,step,7000000,))
$(eval $(call timebase_ptp_test,source,1000000,))

# generator pulses brought close by sets while the data path is stopped, one of three dropped by the
# servo's inbox each round: the pulses shown to the registers against the contexts pushed
TESTS += timebase_ptp_drop
timebase_ptp_drop_TOP := tb_btm_timebase_ptp_drop
timebase_ptp_drop_SRC := $(RTL_SRC) $(wildcard dv/checkers/btm_ptp_chk.sv) dv/checkers/btm_timebase_chk.sv \
	dv/checkers/btm_servo_chk.sv dv/unit/timebase_ptp/tb_btm_timebase_ptp_drop.sv
timebase_ptp_drop_ARGS :=
timebase_ptp_drop_CYCLES := 120000
