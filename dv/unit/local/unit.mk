# local configuration switch, about 1,024 periods (409,600 cycles) per switch point
LOCAL_SRC := rtl/btm_pkg.sv rtl/btm_local_cfg.sv dv/checkers/btm_local_cfg_chk.sv \
	dv/unit/local/tb_btm_local_cfg.sv

TESTS += local_cfg_switch
local_cfg_switch_TOP := tb_btm_local_cfg
local_cfg_switch_SRC := $(LOCAL_SRC)
local_cfg_switch_BUILD := local_cfg
local_cfg_switch_CYCLES := 20000000
local_cfg_switch_ARGS := +seed=1 +max_cycles=$(local_cfg_switch_CYCLES)

TESTS += local_cfg_random
local_cfg_random_TOP := tb_btm_local_cfg
local_cfg_random_SRC := $(LOCAL_SRC)
local_cfg_random_BUILD := local_cfg
local_cfg_random_CYCLES := 20000000
local_cfg_random_ARGS := +seed=7 +period_base=3fe +max_cycles=$(local_cfg_random_CYCLES)
