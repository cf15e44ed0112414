# formal proofs, one SymbiYosys file per unit; the proofs and the tasks of each run in parallel
SBY ?= sby
FORMAL_PROOFS := regs halfband modif framer
FORMAL_PROOFS += local_cfg sinc droop final_fir
FORMAL_TIMEOUT ?= 1800
FORMAL_DIR = $(BUILD)/formal/proof

.PHONY: formal formal-sim
formal: | $(BUILD)
	@mkdir -p $(FORMAL_DIR); \
	for p in $(FORMAL_PROOFS); do \
		rm -rf $(FORMAL_DIR)/$${p}_*; \
		( start=$$(date +%s); \
		  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_DIR)/$$p dv/formal/btm_$$p.sby \
			> $(FORMAL_DIR)/$$p.log 2>&1; \
		  echo $$(( $$(date +%s) - start )) > $(FORMAL_DIR)/$$p.secs ) & \
	done; wait; \
	pass=0; fail=0; \
	for p in $(FORMAL_PROOFS); do \
		secs=$$(cat $(FORMAL_DIR)/$$p.secs); \
		tasks=$$($(SBY) --dumptasks dv/formal/btm_$$p.sby 2>/dev/null); \
		result=PASS; detail=""; [ -n "$$tasks" ] || result=UNDECIDED; \
		for t in $$tasks; do \
			s=$$(cat $(FORMAL_DIR)/$${p}_$$t/status 2>/dev/null | cut -d' ' -f1); \
			detail="$$detail $$t:$${s:-none}"; \
			case "$$s" in PASS) ;; FAIL|ERROR) result=FAIL;; *) [ $$result = FAIL ] || result=UNDECIDED;; esac; \
		done; \
		echo "$$result $$p ($${secs}s,$$detail)"; \
		if [ $$result = PASS ]; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# the properties of the proofs, bound as checkers into the units' own testbenches
REGS_FV_SRC := rtl/btm_pkg.sv rtl/btm_ptp_pkg.sv rtl/btm_pair_pkg.sv rtl/btm_regs_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_1r1w.sv \
	rtl/btm_regs_crc.sv rtl/btm_regs_decode.sv rtl/btm_regs_apb.sv rtl/btm_regs_counter.sv rtl/btm_regs_events.sv rtl/btm_regs_apply.sv \
	rtl/btm_regs_coef.sv rtl/btm_regs_group_delay.sv rtl/btm_regs_chain.sv \
	rtl/btm_regs_servo.sv rtl/btm_regs_shadow.sv rtl/btm_regs_time.sv rtl/btm_regs_ptp.sv rtl/btm_regs.sv \
	dv/checkers/btm_apb_chk.sv dv/checkers/btm_regs_chk.sv dv/checkers/btm_regs_fv_chk.sv \
	dv/unit/regs/tb_btm_regs.sv

define regs_fv_test
TESTS += regs_fv_$(1)
FORMAL_SIM_TESTS += regs_fv_$(1)
regs_fv_$(1)_TOP := tb_btm_regs
regs_fv_$(1)_SRC := $$(REGS_FV_SRC)
regs_fv_$(1)_BUILD := regs_fv_c4
regs_fv_$(1)_PARAMS := -GNumChannels=4 -GNumModulators=2 -GMaxTaps=256
regs_fv_$(1)_ARGS := +test=$(1)
regs_fv_$(1)_CFLAGS := $$(REGS_CFLAGS)
endef
$(foreach t,apply coef reset_traffic apb_random,$(eval $(call regs_fv_test,$(t))))
regs_fv_apply_CYCLES := 20000
regs_fv_coef_CYCLES := 60000
regs_fv_reset_traffic_CYCLES := 30000
regs_fv_apb_random_CYCLES := 40000

HALFBAND_FV_SRC := rtl/btm_pkg.sv rtl/btm_coef_pkg.sv rtl/btm_hb_pkg.sv rtl/btm_ram_core.sv \
	rtl/btm_ram_sp.sv rtl/btm_hb_fifo.sv rtl/btm_hb_csa_tree.sv rtl/btm_hb_arbiter.sv \
	rtl/btm_hb_datapath.sv rtl/btm_hb_filter.sv rtl/btm_halfband.sv \
	dv/checkers/btm_halfband_chk.sv dv/checkers/btm_halfband_fv_chk.sv dv/unit/halfband/tb_btm_halfband.sv

# one rate from reset, so the per-stream counts stay armed
TESTS += halfband_fv_s256_r1
FORMAL_SIM_TESTS += halfband_fv_s256_r1
halfband_fv_s256_r1_TOP := tb_btm_halfband
halfband_fv_s256_r1_SRC := $(HALFBAND_FV_SRC)
halfband_fv_s256_r1_PARAMS := -GNumStreams=256
halfband_fv_s256_r1_BUILD := halfband_fv_s256
halfband_fv_s256_r1_ARGS := +seed=11 +rate=1 +bursts=96 +pace=2 +local_stall=10 +grid_stall=40 \
	+check_bound=1 +max_cycles=500000
halfband_fv_s256_r1_CYCLES := 500000

# epochs, stops and resets
TESTS += halfband_fv_s1
FORMAL_SIM_TESTS += halfband_fv_s1
halfband_fv_s1_TOP := tb_btm_halfband
halfband_fv_s1_SRC := $(HALFBAND_FV_SRC)
halfband_fv_s1_PARAMS := -GNumStreams=1
halfband_fv_s1_BUILD := halfband_fv_s1
halfband_fv_s1_ARGS := +seed=5 +rate=4 +bursts=3000 +pace=1 +back_to_back=1 +local_stall=20 \
	+grid_stall=30 +rate_changes=5 +stops=6 +resets=2 +max_cycles=400000
halfband_fv_s1_CYCLES := 400000

MODIF_FV_SRC := rtl/btm_pkg.sv rtl/btm_sync.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv \
	rtl/btm_ram_1r1w.sv rtl/btm_modif_clock.sv rtl/btm_modif_capture.sv rtl/btm_modif_buffer.sv \
	rtl/btm_modif_pulse.sv rtl/btm_modif_detect.sv rtl/btm_modif_serial.sv rtl/btm_modif.sv \
	dv/checkers/btm_modif_chk.sv dv/checkers/btm_modif_buffer_chk.sv \
	dv/checkers/btm_modif_fv_chk.sv dv/unit/modif/tb_btm_modif.sv

# stalls of the stated bound in every round, and resets in mid-traffic
define modif_fv_test
TESTS += modif_fv_$(1)
FORMAL_SIM_TESTS += modif_fv_$(1)
modif_fv_$(1)_TOP := tb_btm_modif
modif_fv_$(1)_SRC := $$(MODIF_FV_SRC)
modif_fv_$(1)_PARAMS := -GNumChannels=3 -GNumModulators=2
modif_fv_$(1)_BUILD := modif_fv_c3
modif_fv_$(1)_CYCLES := 1000000
modif_fv_$(1)_ARGS := +test=$(1) +seed=$(2) +cycles=1000000
endef
$(eval $(call modif_fv_test,backpressure,13))
$(eval $(call modif_fv_test,reset,19))

FRAMER_FV_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_framer_fifo.sv \
	rtl/btm_framer.sv dv/checkers/btm_axis_chk.sv dv/checkers/btm_framer_chk.sv \
	dv/checkers/btm_framer_fv_chk.sv dv/unit/framer/btm_framer_model_pkg.sv \
	dv/unit/framer/tb_btm_framer.sv

# records lost in a row past the count's saturation, and odd C with random gaps
TESTS += framer_fv_c1
FORMAL_SIM_TESTS += framer_fv_c1
framer_fv_c1_TOP := tb_btm_framer
framer_fv_c1_SRC := $(FRAMER_FV_SRC)
framer_fv_c1_PARAMS := -GNumChannels=1
framer_fv_c1_ARGS := +seed=1 +ready_pct=70 +gap_pct=20 +saturate=1 +max_cycles=150000
framer_fv_c1_CYCLES := 150000

TESTS += framer_fv_c7
FORMAL_SIM_TESTS += framer_fv_c7
framer_fv_c7_TOP := tb_btm_framer
framer_fv_c7_SRC := $(FRAMER_FV_SRC)
framer_fv_c7_PARAMS := -GNumChannels=7
framer_fv_c7_ARGS := +seed=3 +ready_pct=60 +gap_pct=30 +max_cycles=40000
framer_fv_c7_CYCLES := 40000

# pair trim publication at one channel, unbounded
FORMAL_PROOFS += pair_trim

# unit tests that run the checkers of the scheduler, local switch and pair trim proofs
FORMAL_SIM_TESTS += local_cfg_switch local_cfg_random sinc_s1 sinc_s5 sinc_s256 droop_s1 droop_s5 droop_s256
FORMAL_SIM_TESTS += final_fir_lin64_c3 final_fir_stall_c3 final_fir_t64_c1
FORMAL_SIM_TESTS += droop_full_s1 droop_full_s5 final_fir_clean_c3
FORMAL_SIM_TESTS += pair_lms_restart pair_lms_c1 pair_lms_lead pair_lms_converge

# tests moved to the long tier run through long-NAME
formal-sim:
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(filter $(TESTS),$(FORMAL_SIM_TESTS))) \
		$(addprefix long-,$(filter-out $(TESTS),$(FORMAL_SIM_TESTS)))

# resampler and grid token generator, bounded proofs; their properties run in the units' own checkers
FORMAL_PROOFS += resampler token
FORMAL_SIM_TESTS += resampler_ratio resampler_generation resampler_restart resampler_wrap \
	token_rate0 token_epochs token_reset token_field

# PTP capture FIFO (order and count, unbounded at depths 4 and 16) and the pending adjustments (unbounded)
FORMAL_PROOFS += ptp_fifo ptp_pending
