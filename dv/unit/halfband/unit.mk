HALFBAND_SRC := rtl/btm_pkg.sv rtl/btm_coef_pkg.sv rtl/btm_hb_pkg.sv rtl/btm_ram_core.sv \
	rtl/btm_ram_sp.sv rtl/btm_hb_fifo.sv rtl/btm_hb_csa_tree.sv rtl/btm_hb_arbiter.sv \
	rtl/btm_hb_datapath.sv rtl/btm_hb_filter.sv rtl/btm_halfband.sv \
	dv/checkers/btm_halfband_chk.sv dv/unit/halfband/tb_btm_halfband.sv

# worst bursts at full size, one rate each, droop at its own pace, both outputs stalled at random,
# the droop_ready_o bound checked on every burst; each CYCLES budget is the watchdog limit
define halfband_s256_rate
TESTS += halfband_s256_r$(1)
halfband_s256_r$(1)_TOP := tb_btm_halfband
halfband_s256_r$(1)_SRC := $(HALFBAND_SRC)
halfband_s256_r$(1)_PARAMS := -GNumStreams=256
halfband_s256_r$(1)_BUILD := halfband_s256
halfband_s256_r$(1)_ARGS := +seed=$(1)1 +rate=$(1) +bursts=$(2) +pace=2 +local_stall=10 \
	+grid_stall=40 +check_bound=1 +max_cycles=$(3)
halfband_s256_r$(1)_CYCLES := $(3)
endef

$(eval $(call halfband_s256_rate,0,64,300000))
$(eval $(call halfband_s256_rate,1,96,500000))
$(eval $(call halfband_s256_rate,2,128,800000))
$(eval $(call halfband_s256_rate,3,192,1200000))
$(eval $(call halfband_s256_rate,4,256,1500000))

# the burst bound with long stalls on local_o, at the rate where they bite first
TESTS += halfband_s256_bound_stall
halfband_s256_bound_stall_TOP := tb_btm_halfband
halfband_s256_bound_stall_SRC := $(HALFBAND_SRC)
halfband_s256_bound_stall_PARAMS := -GNumStreams=256
halfband_s256_bound_stall_BUILD := halfband_s256
halfband_s256_bound_stall_ARGS := +seed=40 +rate=0 +bursts=40 +pace=2 +local_stall=85 +grid_stall=40 \
	+check_bound=1 +max_cycles=600000
halfband_s256_bound_stall_CYCLES := 600000

# full size with stalls on both outputs, bursts back to back, epochs inside bursts,
# a stop and a reset in mid-traffic
TESTS += halfband_s256_events
halfband_s256_events_TOP := tb_btm_halfband
halfband_s256_events_SRC := $(HALFBAND_SRC)
halfband_s256_events_PARAMS := -GNumStreams=256
halfband_s256_events_BUILD := halfband_s256
halfband_s256_events_ARGS := +seed=7 +rate=3 +bursts=192 +pace=1 +back_to_back=1 +local_stall=30 \
	+grid_stall=30 +rate_changes=3 +stops=1 +resets=1 +max_cycles=1500000
halfband_s256_events_CYCLES := 1500000

# long stalls on both outputs fill every queue, at the rate with the densest local outputs
# and at the rate where held local outputs back up into the recirculation queue
define halfband_s256_stall
TESTS += halfband_s256_stall_r$(1)
halfband_s256_stall_r$(1)_TOP := tb_btm_halfband
halfband_s256_stall_r$(1)_SRC := $(HALFBAND_SRC)
halfband_s256_stall_r$(1)_PARAMS := -GNumStreams=256
halfband_s256_stall_r$(1)_BUILD := halfband_s256
halfband_s256_stall_r$(1)_ARGS := +seed=9$(1) +rate=$(1) +bursts=24 +pace=1 +back_to_back=1 \
	+local_stall=85 +grid_stall=85 +max_cycles=600000
halfband_s256_stall_r$(1)_CYCLES := 600000
endef

$(eval $(call halfband_s256_stall,0))
$(eval $(call halfband_s256_stall,1))

# one stream: every job meets the previous job's window in flight
TESTS += halfband_s1
halfband_s1_TOP := tb_btm_halfband
halfband_s1_SRC := $(HALFBAND_SRC)
halfband_s1_PARAMS := -GNumStreams=1
halfband_s1_BUILD := halfband_s1
halfband_s1_ARGS := +seed=5 +rate=4 +bursts=3000 +pace=1 +back_to_back=1 +local_stall=20 \
	+grid_stall=30 +rate_changes=5 +stops=6 +resets=2 +max_cycles=400000
halfband_s1_CYCLES := 400000

TESTS += halfband_s6
halfband_s6_TOP := tb_btm_halfband
halfband_s6_SRC := $(HALFBAND_SRC)
halfband_s6_PARAMS := -GNumStreams=6
halfband_s6_BUILD := halfband_s6
halfband_s6_ARGS := +seed=3 +rate=2 +bursts=1200 +pace=1 +back_to_back=1 +local_stall=20 \
	+grid_stall=30 +rate_changes=4 +stops=2 +resets=2 +max_cycles=400000
halfband_s6_CYCLES := 400000

# many stops, a third of them one cycle long with jobs in every pipeline stage
TESTS += halfband_s1_stops
halfband_s1_stops_TOP := tb_btm_halfband
halfband_s1_stops_SRC := $(HALFBAND_SRC)
halfband_s1_stops_PARAMS := -GNumStreams=1
halfband_s1_stops_BUILD := halfband_s1
halfband_s1_stops_ARGS := +seed=21 +rate=4 +bursts=3000 +pace=1 +back_to_back=1 +local_stall=20 \
	+grid_stall=30 +rate_changes=2 +stops=40 +resets=1 +max_cycles=400000
halfband_s1_stops_CYCLES := 400000
