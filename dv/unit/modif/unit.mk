# modulator interface unit tests, cycle budgets in NAME_CYCLES (watchdog limit)
MODIF_SRC := rtl/btm_pkg.sv rtl/btm_sync.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_ram_1r1w.sv \
	rtl/btm_modif_clock.sv rtl/btm_modif_capture.sv rtl/btm_modif_buffer.sv rtl/btm_modif_pulse.sv \
	rtl/btm_modif_detect.sv rtl/btm_modif_serial.sv rtl/btm_modif.sv \
	dv/checkers/btm_modif_chk.sv dv/checkers/btm_modif_buffer_chk.sv dv/unit/modif/tb_btm_modif.sv

define modif_test
TESTS += modif_$(1)_$(2)
modif_$(1)_$(2)_TOP := tb_btm_modif
modif_$(1)_$(2)_SRC := $$(MODIF_SRC)
modif_$(1)_$(2)_PARAMS := $(3)
modif_$(1)_$(2)_BUILD := modif_$(2)
modif_$(1)_$(2)_CYCLES := $(4)
modif_$(1)_$(2)_ARGS := +test=$(1) +seed=$(5) +cycles=$(4) $(6)
endef

MODIF_C1 := -GNumChannels=1 -GNumModulators=2
MODIF_C3 := -GNumChannels=3 -GNumModulators=2
MODIF_C128 := -GNumChannels=128 -GNumModulators=2
MODIF_C2M1 := -GNumChannels=2 -GNumModulators=1

$(eval $(call modif_test,capture,c1,$(MODIF_C1),1500000,1,))
$(eval $(call modif_test,capture,c3,$(MODIF_C3),1500000,2,))
$(eval $(call modif_test,capture,c128,$(MODIF_C128),1000000,3,))
$(eval $(call modif_test,capture,c2m1,$(MODIF_C2M1),1500000,4,))
$(eval $(call modif_test,offset,c1,$(MODIF_C1),1000000,5,))
$(eval $(call modif_test,offset,c3,$(MODIF_C3),1000000,6,+period_base=fffffd80))
$(eval $(call modif_test,offset,c128,$(MODIF_C128),1000000,7,))
$(eval $(call modif_test,offset,c2m1,$(MODIF_C2M1),1000000,8,))
$(eval $(call modif_test,unstable,c1,$(MODIF_C1),3200000,9,+period_base=000fff10))
$(eval $(call modif_test,unstable,c3,$(MODIF_C3),3200000,10,+period_base=000fff10))
$(eval $(call modif_test,unstable,c128,$(MODIF_C128),3200000,11,+period_base=000fff10))
$(eval $(call modif_test,unstable,c2m1,$(MODIF_C2M1),3200000,12,+period_base=000fff10))
$(eval $(call modif_test,backpressure,c3,$(MODIF_C3),1000000,13,))
$(eval $(call modif_test,backpressure,c128,$(MODIF_C128),1000000,14,))
$(eval $(call modif_test,backpressure,c2m1,$(MODIF_C2M1),1000000,15,))
$(eval $(call modif_test,overrun,c128,$(MODIF_C128),500000,16,+modif_expect_overrun))
$(eval $(call modif_test,overrun,c2m1,$(MODIF_C2M1),500000,17,+modif_expect_overrun))
$(eval $(call modif_test,reset,c1,$(MODIF_C1),1000000,18,))
$(eval $(call modif_test,reset,c3,$(MODIF_C3),1000000,19,))
$(eval $(call modif_test,reset,c128,$(MODIF_C128),1000000,20,))
$(eval $(call modif_test,reset,c2m1,$(MODIF_C2M1),1000000,21,))
$(eval $(call modif_test,switch,c1,$(MODIF_C1),1000000,22,))
$(eval $(call modif_test,switch,c3,$(MODIF_C3),1000000,23,+period_base=0ffffa00))
$(eval $(call modif_test,switch,c128,$(MODIF_C128),1000000,24,))
$(eval $(call modif_test,switch,c2m1,$(MODIF_C2M1),1000000,25,))
