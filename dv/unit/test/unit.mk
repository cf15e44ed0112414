# test and statistics unit, cycle budgets in the NAME_CYCLES notes
TEST_UNIT_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_test_sine_table.sv \
	rtl/btm_test_sine.sv rtl/btm_test_signal.sv rtl/btm_test_count.sv rtl/btm_test.sv \
	dv/checkers/btm_test_chk.sv dv/unit/test/tb_btm_test.sv

# S = 6 unless the name says otherwise
define test_unit_case
TESTS += test_$(1)
test_$(1)_TOP := tb_btm_test
test_$(1)_SRC := $(TEST_UNIT_SRC)
test_$(1)_BUILD := test_$(2)
test_$(1)_PARAMS := $(3)
test_$(1)_ARGS := +test=$(4) +seed=$(5) +cycles=$(6) $(7)
test_$(1)_CYCLES := $(6)
endef

$(eval $(call test_unit_case,pulse,s6,-GNumChannels=3 -GNumModulators=2,pulse,1,1500000))
$(eval $(call test_unit_case,step,s6,-GNumChannels=3 -GNumModulators=2,step,2,1100000))
$(eval $(call test_unit_case,sine,s6,-GNumChannels=3 -GNumModulators=2,sine,3,1000000))
$(eval $(call test_unit_case,dac,s6,-GNumChannels=3 -GNumModulators=2,dac,4,6000000))
$(eval $(call test_unit_case,count,s6,-GNumChannels=3 -GNumModulators=2,count,5,600000))
$(eval $(call test_unit_case,regs,s6,-GNumChannels=3 -GNumModulators=2,regs,6,50000))
$(eval $(call test_unit_case,reset,s6,-GNumChannels=3 -GNumModulators=2,reset,7,300000))
$(eval $(call test_unit_case,count_s1,s1,-GNumChannels=1 -GNumModulators=1,count,8,600000))
$(eval $(call test_unit_case,reset_s1,s1,-GNumChannels=1 -GNumModulators=1,reset,9,300000))
$(eval $(call test_unit_case,count_s256,s256,-GNumChannels=128 -GNumModulators=2,count,10,2500000,+rounds=200))
$(eval $(call test_unit_case,sine_s256,s256,-GNumChannels=128 -GNumModulators=2,sine,11,1000000))

# the sinc takes each word as late as the modulator interface allows (4,588 cycles of stall at full
# size), and just past the 4,540 cycles that a single held word covered
$(eval $(call test_unit_case,stall_s256,s256,-GNumChannels=128 -GNumModulators=2,stall,12,250000,+stall=4588))
$(eval $(call test_unit_case,stall_4541_s256,s256,-GNumChannels=128 -GNumModulators=2,stall,13,250000,+stall=4541))

# the committed sine table must be what its generator writes
.PHONY: test-sine-table
test-sine-table: | $(BUILD)
	$(PYTHON) scripts/btm_sine_gen.py --check --out $(BUILD)/btm_test_sine_table.sv
	diff -u rtl/btm_test_sine_table.sv $(BUILD)/btm_test_sine_table.sv
	@echo "sine table matches its generator"
