# gate-level run of a small build from x in icarus, outside ci (make gate)
IVERILOG ?= iverilog
VVP ?= vvp
GATE_PARAMS ?= NumChannels 1 NumModulators 1 MaxTaps 64
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(GATE_DIR)/btm_dfe_gate.v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MODELS = dv/gate/btm_gate_ram.v $(wildcard dv/gate/fakeram7_*.v)
GATE_TB = dv/gate/tb_btm_gate.sv
GATE_TB_PARAMS = $(foreach p,$(shell printf '%s=%s\n' $(GATE_PARAMS)),-Ptb_btm_gate.$(p))

# known messages of icarus on the asap7 cell models, every other compiler message fails the run
GATE_KNOWN_MESSAGES := sorry: ifnone with an edge-sensitive path is not supported

.PHONY: gate gate-synth gate-init0 gate-init1 gate-params gate-rtl

gate-synth: $(GATE_NETLIST)

# the size of the last synthesis, rewritten only when GATE_PARAMS change
$(GATE_DIR)/params.txt: gate-params
	@mkdir -p $(GATE_DIR); echo "$(GATE_PARAMS)" | cmp -s - $@ || echo "$(GATE_PARAMS)" > $@

# yosys with the flow's settings and an untimed abc (dv/gate/gate_synth.tcl); a new size or RTL synthesizes
# afresh
$(GATE_NETLIST): $(RTL_SRC) syn/config.mk dv/gate/gate_synth.tcl $(GATE_DIR)/params.txt
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -f $@ && mkdir -p $(GATE_DIR)
	@echo "gate: synthesis of btm_dfe ($(GATE_PARAMS)), log $(GATE_DIR)/synth.log"
	@start=$$(date +%s); \
	BTM_ROOT=$(CURDIR) BTM_OUT=$(CURDIR)/$(GATE_DIR) BTM_PARAMS="$(GATE_PARAMS)" TMPDIR=/tmp \
		$(YOSYS) -q -l $(GATE_DIR)/synth.log -c dv/gate/gate_synth.tcl > $(GATE_DIR)/synth.out 2>&1 || \
		{ tail -20 $(GATE_DIR)/synth.out; echo "FAIL gate: synthesis"; exit 1; }; \
	echo "gate: synthesis took $$(( $$(date +%s) - start )) s"
	@test -s $@ || { echo "FAIL gate: no netlist"; exit 1; }
	@grep -m1 -i 'cells' $(GATE_DIR)/stat.txt

# compile and run; GATE_INIT=0 or 1 starts every flop and macro word at that value instead of x
GATE_INIT ?=
# plusargs of the run, for example +dac for the test dac pattern (about 11,600 more cycles)
GATE_ARGS ?=
gate_init_files = $(if $(GATE_INIT),dv/gate/btm_gate_flops.v,$(filter %SEQ_RVT_TT_220101.v,$(GATE_CELLS)))
gate_cell_files = $(filter-out %SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(gate_init_files)
gate_tag = $(if $(GATE_INIT),init$(GATE_INIT),x)
gate_init_define = $(if $(GATE_INIT),-DBTM_GATE_INIT=1\'b$(GATE_INIT))

# GATE_FROM names a netlist made elsewhere (the flow's 1_2_yosys.v, or a routed one), run as it is
GATE_FROM ?=
gate_netlist = $(or $(GATE_FROM),$(GATE_NETLIST))

gate: $(if $(GATE_FROM),,$(GATE_NETLIST))
	@test -s $(gate_netlist) || { echo "FAIL gate: no netlist $(gate_netlist)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@log=$(GATE_DIR)/sim_$(gate_tag).log; start=$$(date +%s); \
	$(IVERILOG) -g2012 -o $(GATE_DIR)/tb_$(gate_tag).vvp -s tb_btm_gate $(GATE_TB_PARAMS) $(gate_init_define) \
		$(GATE_TB) $(GATE_MODELS) $(gate_netlist) $(gate_cell_files) > $$log 2>&1; rc=$$?; \
	unknown=$$(grep -v -F '$(GATE_KNOWN_MESSAGES)' $$log | grep -c .); \
	if [ $$rc -ne 0 ] || [ $$unknown -ne 0 ]; then \
		grep -v -F '$(GATE_KNOWN_MESSAGES)' $$log | head -20; echo "FAIL gate: iverilog (rc $$rc)"; exit 1; \
	fi; \
	$(VVP) -n $(GATE_DIR)/tb_$(gate_tag).vvp $(if $(GATE_INIT),+gate_init=$(GATE_INIT)) $(GATE_ARGS) >> $$log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	grep '^gate:' $$log; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -q '^ERROR\|TEST FAILED\|^VVP\|rror:' $$log; then \
		echo "PASS gate $(gate_tag) ($${secs}s, log $$log)"; \
	else \
		grep -m10 'ERROR\|FAILED\|rror' $$log; echo "FAIL gate $(gate_tag) ($${secs}s, log $$log)"; exit 1; \
	fi

gate-init0:
	@$(MAKE) --no-print-directory gate GATE_INIT=0

gate-init1:
	@$(MAKE) --no-print-directory gate GATE_INIT=1

# the same testbench on the RTL in Verilator, at the same size, to check the testbench itself
gate_rtl_params = $(foreach p,$(shell printf '%s=%s\n' $(GATE_PARAMS)),-G$(p))
gate-rtl: | $(BUILD)
	@mkdir -p $(GATE_DIR)/rtl
	@$(VERILATOR) --binary --timing --timescale 1ns/1ps -j 2 -O1 -Wno-fatal -Wno-lint -Wno-style \
		-Wno-TIMESCALEMOD -DBTM_GATE_RTL -Irtl --top-module tb_btm_gate $(gate_rtl_params) \
		--Mdir $(GATE_DIR)/rtl $(RTL_SRC) $(GATE_TB) > $(GATE_DIR)/rtl/build.log 2>&1 || \
		{ tail -20 $(GATE_DIR)/rtl/build.log; echo "FAIL gate-rtl: build"; exit 1; }
	@$(GATE_DIR)/rtl/Vtb_btm_gate +dac > $(GATE_DIR)/rtl/run.log 2>&1; rc=$$?; \
	grep '^gate:' $(GATE_DIR)/rtl/run.log; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/rtl/run.log && \
	   ! grep -q '^ERROR\|TEST FAILED' $(GATE_DIR)/rtl/run.log; then echo "PASS gate-rtl"; \
	else grep -m10 'ERROR\|FAILED' $(GATE_DIR)/rtl/run.log; echo "FAIL gate-rtl"; exit 1; fi
