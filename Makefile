# Batumi-DFE build and test

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)

RTL_F := rtl/btm_dfe.f
RTL_SRC = $(shell sed -e 's/\#.*//' $(RTL_F))

# simulation flags shared by every test build
SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j 4 -O3 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	-CFLAGS -O1 -Irtl -Idv/tb -Idv/model -Idv/unit
SIM_RUN_FLAGS := +verilator+rand+reset+2 +btm_ram_random

# line, branch and cover-point coverage, in a build folder of its own (make coverage)
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
SIM_FLAGS += --coverage-line --coverage-user
cov_run = +verilator+coverage+file+$(BUILD)/cov/$(1).dat
endif

TESTS :=
LONG_TESTS :=
KNOWN_FAIL :=

# compiler cache for the simulation builds, shared by the mutants' copies of the tree
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/formal/formal.mk
-include dv/tb/top.mk
-include dv/gate/gate.mk

# long runs kept out of make test and CI so that CI fits a two-core host; each is covered there by
# the test named in doc/verification.rst, and make test-long or make long-NAME runs it
CI_MOVED := servo_noise servo_dropouts servo_khz timebase_servo_return timebase_servo_glitch \
	timebase_servo_missed local_cfg_random top_stop_protect top_reset top_pair_short \
	top_pair_rate4_short top_crc top_timepulse top_test_counters top_rate3 top_rate4 top_reconfigure \
	top_unstable top_alias_r0 top_ppm_minus top_pair_low_energy top_m1_c3 pair_lms_s256 top_rate2 \
	top_test_dac top_lin256_c2 $(SERVO_SEED_TESTS)
TESTS := $(filter-out $(CI_MOVED),$(TESTS))
LONG_TESTS += $(CI_MOVED)

.PHONY: all ci lint coef-check header-check elab builds test coverage known-issues mutants synth pnr pnr-grt \
	clean help list-tests
all: lint elab test

# name, build and expected wall time of every test, for scripts
list-tests:
	@printf '%s %s %s %s\n' $(foreach t,$(TESTS),$(t) $($(t)_BUILD) $(or $($(t)_SECONDS),-) $(or $($(t)_CYCLES),0)) | \
		awk '{ print $$1, $$2, ($$3 == "-" ? $$4 / 100000 : $$3) }'

help:
	@echo "targets: ci lint coef-check header-check elab formal test test-long coverage mutants gate synth pnr pnr-grt clean"
	@echo "single test: make test-NAME (fast tier) or make long-NAME (long tier)   tests: $(TESTS)"

# every test NAME has NAME_TOP, NAME_SRC, optional NAME_BUILD (shared binary),
# NAME_PARAMS (verilator -G), NAME_CFLAGS (C++ flags after the shared ones), NAME_ARGS (plusargs),
# NAME_CYCLES (budget) and NAME_SECONDS (measured wall time, for the start order);
# tests that share a build take top, sources and parameters from the first of them
$(foreach t,$(TESTS),$(eval $(t)_BUILD ?= $(t)))
BUILD_KEYS := $(sort $(foreach t,$(TESTS),$($(t)_BUILD)))
$(foreach b,$(BUILD_KEYS),$(eval BUILD_FIRST_$(b) := \
	$(firstword $(foreach t,$(TESTS),$(if $(filter $(b),$($(t)_BUILD)),$(t))))))

define build_template
$(BUILD)/sim/$(1)/V$$($$(BUILD_FIRST_$(1))_TOP): $$($$(BUILD_FIRST_$(1))_SRC) | $(BUILD)
	@mkdir -p $(BUILD)/sim/$(1)
	@echo "build $(1)"
	@$(VERILATOR) $(SIM_FLAGS) $$(addprefix -CFLAGS ,$$($$(BUILD_FIRST_$(1))_CFLAGS)) \
		$$($$(BUILD_FIRST_$(1))_PARAMS) --top-module $$($$(BUILD_FIRST_$(1))_TOP) \
		--Mdir $(BUILD)/sim/$(1) $$(filter %.sv,$$($$(BUILD_FIRST_$(1))_SRC)) \
		> $(BUILD)/sim/$(1)/build.log 2>&1 || \
		{ tail -40 $(BUILD)/sim/$(1)/build.log; exit 1; }
endef

define test_template
$(1)_BIN = $(BUILD)/sim/$$($(1)_BUILD)/V$$($(1)_TOP)
.PHONY: build-$(1)
build-$(1): $$($(1)_BIN)
test-$(1): $$($(1)_BIN)
	@mkdir -p $(BUILD)/log
	@start=$$$$(date +%s); \
	mkdir -p $(BUILD)/cov; \
	$$($(1)_BIN) $(SIM_RUN_FLAGS) $$($(1)_ARGS) $(call cov_run,$(1)) > $(BUILD)/log/$(1).log 2>&1; rc=$$$$?; \
	secs=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/log/$(1).log && \
	   ! grep -q '^%Error\|TEST FAILED' $(BUILD)/log/$(1).log; then \
		echo "PASS $(1) ($$$${secs}s)"; echo pass > $(BUILD)/log/$(1).result; \
	else \
		echo "FAIL $(1) ($$$${secs}s, log $(BUILD)/log/$(1).log)"; grep -m5 'Error\|FAILED\|fatal' $(BUILD)/log/$(1).log; \
		echo fail > $(BUILD)/log/$(1).result; \
	fi
endef

$(foreach b,$(BUILD_KEYS),$(eval $(call build_template,$(b))))
$(foreach t,$(TESTS),$(eval $(call test_template,$(t))))

$(BUILD):
	@mkdir -p $(BUILD)

# listed known failures run in their own target and never fail the build
RUN_TESTS = $(filter-out $(KNOWN_FAIL),$(TESTS))

# expected wall time of a test: NAME_SECONDS where measured, else its budget at 100,000 cycles a second
longest_first = $(shell printf '%s %s %s\n' $(foreach t,$(1),$(t) $(or $($(t)_SECONDS),-) $(or $($(t)_CYCLES),0)) | \
	awk '{ print ($$2 == "-" ? $$3 / 100000 : $$2), $$1 }' | sort -k1,1nr -k2,2 | cut -d' ' -f2)

# every build first, then the longest runs first; with builds still running, make would start
# whichever run is ready and leave the longest for the end
builds:
	@$(MAKE) --no-print-directory -s -k -j $(JOBS) $(addprefix build-,$(call longest_first,$(RUN_TESTS))) || true

test:
	@mkdir -p $(BUILD)/log; rm -f $(BUILD)/log/*.result
	@$(MAKE) --no-print-directory -s builds
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(call longest_first,$(RUN_TESTS))) || true
	@pass=0; fail=0; \
	for t in $(RUN_TESTS); do \
		r=$$(cat $(BUILD)/log/$$t.result 2>/dev/null || echo "not run"); \
		if [ "$$r" = pass ]; then pass=$$((pass+1)); else fail=$$((fail+1)); echo "failed: $$t ($$r)"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# the suite again with coverage in its own folder, then lines, branches and cover points of rtl/
# figures below the limit that the README lists as known issues do not fail the target
COVERAGE_LIMIT ?= 90
COVERAGE_KNOWN :=
# the sine table is a generated constant case list, one line per entry, checked whole against its
# generator by make test-sine-table
COVERAGE_EXCLUDE := rtl/btm_test_sine_table.sv
# cover properties that no test of the suite hits, each listed as a known issue in the README (none)
COVERAGE_KNOWN_POINTS :=
# every design file with procedural code must appear in the figures (packages and the top, which only
# connects the units, may have no line to count)
COVERAGE_SOURCES = $(shell grep -l -E '^\s*(always|always_ff|always_comb|initial|function|task)\b' \
	$(filter-out %_pkg.sv,$(RTL_SRC)))
coverage:
	@rm -rf $(BUILD)/coverage/cov
	@$(MAKE) --no-print-directory COVERAGE=1 BUILD=$(BUILD)/coverage test
	$(PYTHON) scripts/btm_coverage.py --dir $(BUILD)/coverage/cov --limit $(COVERAGE_LIMIT) \
		--known "$(COVERAGE_KNOWN)" --exclude "$(COVERAGE_EXCLUDE)" --tests "$(RUN_TESTS)" \
		--sources "$(COVERAGE_SOURCES)" --known-points "$(COVERAGE_KNOWN_POINTS)"

known-issues:
	@mkdir -p $(BUILD)/log
	@$(if $(KNOWN_FAIL),$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(KNOWN_FAIL)) \
		> /dev/null 2>&1 || true,echo "no known issue test is listed")
	@for t in $(KNOWN_FAIL); do \
		r=$$(cat $(BUILD)/log/$$t.result 2>/dev/null || echo "not run"); \
		if [ "$$r" = pass ]; then echo "known issue test now passes: $$t"; \
		else echo "known issue test still fails: $$t ($$r)"; fi; \
	done

# lint: verilator -Wall and slang on each shipped build, waivers in rtl/lint/
LINT_BUILDS := default small single
lint_default_PARAMS :=
lint_small_PARAMS := -GNumChannels=3 -GNumModulators=2 -GMaxTaps=64
lint_single_PARAMS := -GNumChannels=1 -GNumModulators=1 -GMaxTaps=64

lint:
	@set -e; for b in $(LINT_BUILDS); do \
		case $$b in default) p="$(lint_default_PARAMS)";; small) p="$(lint_small_PARAMS)";; single) p="$(lint_single_PARAMS)";; esac; \
		echo "verilator -Wall $$b $$p"; \
		$(VERILATOR) --lint-only -Wall --top-module btm_dfe $$p rtl/lint/waivers.vlt $(RTL_SRC); \
		echo "slang (synthesis view) $$b $$p"; \
		$(SLANG) -q -D SYNTHESIS --top btm_dfe $$p $(RTL_SRC); \
	done
	@echo "verible-verilog-format --verify rtl/"
	@for f in $$(ls rtl/*.sv | grep -v btm_coef_pkg.sv); do \
		verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; exit 1; }; \
	done
	@echo "lint passed"

# elab: yosys reads the whole design, no latch, loop, undriven or multiply driven net
elab: | $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -p "read_slang -D SYNTHESIS --top btm_dfe $(RTL_SRC); \
		script syn/elab.ys"
	@echo "elab passed"

# one-line mutants from dv/mutants/mutants.tsv, each applied to a copy and run against its tests;
# the copies are built with this make's COVERAGE, so that in CI they find the suite's objects in the
# compiler cache (MUTANTS_FLAGS=--no-warm there, since the suite has built every unchanged binary)
MUTANTS_FLAGS ?=
mutants:
	$(PYTHON) scripts/btm_mutants.py run --jobs $(JOBS) --build $(BUILD) --set COVERAGE=$(COVERAGE) \
		$(MUTANTS_FLAGS)

# asap7 flow, outside CI: synth at full size, pnr unit by unit (sizes in syn/config.mk)
# flow stages run at full size after synthesis, for example SYNTH_STAGES="floorplan place cts grt"
SYNTH_STAGES ?= floorplan
# smallest first
PNR_UNITS = btm_local_cfg btm_token_gen btm_timebase btm_ptp btm_framer btm_sinc btm_test btm_final_fir \
	btm_droop btm_pair btm_modif btm_resampler btm_halfband btm_regs
UNIT ?= $(PNR_UNITS)
FLOW_RUN = @test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; \
	mkdir -p $(BUILD)/flow/$(1) && cd $(BUILD)/flow/$(1) && TMPDIR=/tmp \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk BTM_ROOT=$(CURDIR) \
	NUM_CORES=$(JOBS) $(2)

synth:
	$(call FLOW_RUN,full,synth)
	$(call FLOW_RUN,full,$(SYNTH_STAGES))

# every unit is laid out and checked even when an earlier one misses
pnr:
	@mkdir -p $(BUILD)/flow; failed=""; for unit in $(UNIT); do \
		start=$$(date +%s); \
		( $(subst @,,$(call FLOW_RUN,$$unit,DESIGN_NAME=$$unit finish)) ) > $(BUILD)/flow/$$unit.log 2>&1; \
		echo "$$unit: flow exit $$?, $$(( $$(date +%s) - start )) s, log in $(BUILD)/flow/$$unit.log"; \
		$(PYTHON) scripts/btm_flow_report.py $(BUILD)/flow/$$unit $$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr missed:$$failed"; exit 1; fi

# a unit through global routing only, timed at both corners on the global route's estimated
# parasitics; the figures go to build/flow/<unit>/reports_grt
pnr-grt:
	@mkdir -p $(BUILD)/flow; for unit in $(UNIT); do \
		( ( $(subst @,,$(call FLOW_RUN,$$unit,DESIGN_NAME=$$unit grt)) ) && \
		  ( $(subst @,,$(call FLOW_RUN,$$unit,DESIGN_NAME=$$unit REPORTS_DIR=$(CURDIR)/$(BUILD)/flow/$$unit/reports_grt \
			run RUN_SCRIPT=$(CURDIR)/syn/grt_report.tcl)) ) ) > $(BUILD)/flow/$$unit.grt.log 2>&1 || \
		{ echo "$$unit: flow failed, log in $(BUILD)/flow/$$unit.grt.log"; exit 1; }; \
		echo "$$unit:"; cat $(BUILD)/flow/$$unit/reports_grt/btm_corners.rpt || exit 1; \
	done

# the committed coefficient package, sine table and resampler prototype must be what their generators write
coef-check: test-sine-table | $(BUILD)
	$(PYTHON) scripts/btm_coef_gen.py --out $(BUILD)/btm_coef_pkg.sv
	diff -u rtl/btm_coef_pkg.sv $(BUILD)/btm_coef_pkg.sv
	@echo "coefficient package matches its generator"
	$(PYTHON) scripts/btm_proto_gen.py --out $(BUILD)/btm_prototype.hex
	diff -q dv/tests/cases/btm_prototype.hex $(BUILD)/btm_prototype.hex
	@echo "resampler prototype matches its generator"

# the register header must carry every register of doc/interface.rst and doc/test.rst and the record
# format of doc/interface.rst, and compile as C99
header-check: | $(BUILD)
	$(PYTHON) scripts/btm_regs_check.py --build $(BUILD)/header

# compiler cache hits since the last count, which starts a new one
ccache_hits = if [ -n "$(OBJCACHE)" ]; then $(OBJCACHE) --print-stats | awk '$$1 ~ /^(direct|preprocessed)_cache_hit$$/ \
	{ hit += $$2 } $$1 == "cache_miss" { miss += $$2 } \
	END { printf "compiler cache, $(1): %d of %d compilations hit\n", hit, hit + miss }'; $(OBJCACHE) -z > /dev/null; fi

# everything CI runs, in one command; coverage runs the whole suite, so test is not repeated. The
# checks and proofs run beside the suite's builds. The mutants start once the suite is built and run
# beside its runs, built with the coverage flags so that their copies hit the suite's compiler cache.
# The known failures reuse the suite's binaries.
ci: | $(BUILD)
	@mkdir -p $(BUILD)/log; rm -f $(BUILD)/log/ci_*.rc; start=$$(date +%s); \
	if [ -n "$(OBJCACHE)" ]; then $(OBJCACHE) -z > /dev/null; fi; \
	( $(MAKE) --no-print-directory -k lint coef-check header-check elab formal > $(BUILD)/log/ci_checks.log 2>&1; \
	  echo $$? > $(BUILD)/log/ci_checks.rc ) & \
	nice -n 10 $(MAKE) --no-print-directory COVERAGE=1 BUILD=$(BUILD)/coverage builds; \
	echo "suite built at $$(( $$(date +%s) - start )) s"; \
	$(call ccache_hits,suite builds); \
	( nice -n 10 $(MAKE) --no-print-directory COVERAGE=1 MUTANTS_FLAGS=--no-warm mutants > $(BUILD)/log/ci_mutants.log 2>&1; \
	  echo $$? > $(BUILD)/log/ci_mutants.rc; echo "mutants done at $$(( $$(date +%s) - start )) s" >> $(BUILD)/log/ci_mutants.log ) & \
	nice -n 10 $(MAKE) --no-print-directory coverage; echo $$? > $(BUILD)/log/ci_coverage.rc; \
	echo "suite done at $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory COVERAGE=1 BUILD=$(BUILD)/coverage known-issues; \
	wait; \
	cat $(BUILD)/log/ci_checks.log $(BUILD)/log/ci_mutants.log; \
	$(call ccache_hits,mutants); \
	pass=0; fail=0; \
	for stage in checks coverage mutants; do \
		if [ "$$(cat $(BUILD)/log/ci_$$stage.rc 2>/dev/null)" = 0 ]; then pass=$$((pass+1)); \
		else fail=$$((fail+1)); echo "failed: $$stage"; fi; \
	done; \
	echo "ci took $$(( $$(date +%s) - start )) s"; \
	echo "stages: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD)
