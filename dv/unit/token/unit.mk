# interval context FIFO and grid token generator, cycle budgets in the NAME_CYCLES notes
TOKEN_SRC := rtl/btm_pkg.sv rtl/btm_ram_core.sv rtl/btm_ram_sp.sv rtl/btm_fir_csa_tree.sv \
	rtl/btm_ctx_fifo.sv rtl/btm_token_slew.sv rtl/btm_token_datapath.sv rtl/btm_token_gen.sv \
	dv/checkers/btm_ctx_fifo_chk.sv dv/checkers/btm_token_gen_chk.sv \
	dv/unit/token/tb_btm_token_gen.sv

token_rate0_CYCLES := 20000
token_rate1_CYCLES := 15000
token_rate2_CYCLES := 12000
token_rate3_CYCLES := 12000
token_rate4_CYCLES := 12000
token_epochs_CYCLES := 20000
token_deep_CYCLES := 15000
token_idle_CYCLES := 15000
token_late_CYCLES := 20000
token_throughput_CYCLES := 20000
token_reset_CYCLES := 25000
token_overrun_CYCLES := 20000
token_field_CYCLES := 300000

define token_test
TESTS += token_$(1)
token_$(1)_TOP := tb_btm_token_gen
token_$(1)_SRC := $$(TOKEN_SRC)
token_$(1)_BUILD := token
token_$(1)_ARGS := +test=$(1) +seed=$(2) +max_cycles=$$(token_$(1)_CYCLES)
endef

$(eval $(call token_test,rate0,11))
$(eval $(call token_test,rate1,12))
$(eval $(call token_test,rate2,13))
$(eval $(call token_test,rate3,14))
$(eval $(call token_test,rate4,15))
$(eval $(call token_test,epochs,16))
$(eval $(call token_test,deep,17))
$(eval $(call token_test,idle,18))
$(eval $(call token_test,late,19))
$(eval $(call token_test,throughput,20))
$(eval $(call token_test,reset,21))
$(eval $(call token_test,overrun,22))
$(eval $(call token_test,field,23))
