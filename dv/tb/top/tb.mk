# Top-level testbench of Itasca-ESW: the whole switch (rtl/ita_esw.f) in ita_tb_top with the
# class-based environment (dv/env), the reference model (dv/model) and the tests of this
# folder, one test per run, selected by +test=NAME.
#   top      : both shipped configurations (the model's parse, random unicast, reset of every
#              domain, buffer exhaustion, idle latency, MAC table writes under traffic,
#              interrupts, single-domain resets); on the Edge-switch also its performance
#              targets (line_rate: 20,000 64-byte frames with tvalid held high; line_rate_25g:
#              the same with the 25GbE spacing; parser_burst: the ingress-FIFO burst;
#              mc_target, incast, dwrr: the multicast, incast and DWRR targets)
# dv/tb/top/cov_report.sh $(BUILD)/test/top_edge $(BUILD)/test/top_lab reads the coverage data.
# Every run starts from random initial state (dv/run_test.sh gives +verilator+rand+reset+2)
# with assertions on; +verilator+error+limit lets a run report several errors before it stops.
# Coverage data (--coverage-user) goes to $(BUILD)/test/<tb>_<cfg>/<run>.dat.

TOP_COMMON_ARGS := +verilator+error+limit+20

TB_NAMES += top
top_TOP := ita_tb_top
top_FILES := -F dv/tb/top/files.f
top_CFGS := edge lab
top_RUNS := model_parse random_unicast reset_traffic buffer_exhaust idle_latency table_writes \
  interrupts reset_domains driver routed route_change mc_random edits learning counters shaper
top_VFLAGS := --coverage-user --timescale 1ps/1ps
top_ARGS_model_parse := $(TOP_COMMON_ARGS) +test=model_parse +seed=3
top_ARGS_random_unicast := $(TOP_COMMON_ARGS) +test=random_unicast +seed=7 +frames=2000
top_ARGS_reset_traffic := $(TOP_COMMON_ARGS) +test=reset_traffic +seed=11 +frames=500 +resets=2
top_ARGS_buffer_exhaust := $(TOP_COMMON_ARGS) +test=buffer_exhaust +seed=29
top_ARGS_idle_latency := $(TOP_COMMON_ARGS) +test=idle_latency +seed=5 +samples=16
top_ARGS_table_writes := $(TOP_COMMON_ARGS) +test=table_writes +seed=23 +writes=40
top_ARGS_interrupts := $(TOP_COMMON_ARGS) +test=interrupts +seed=31 +frames=150
top_ARGS_reset_domains := $(TOP_COMMON_ARGS) +test=reset_domains +seed=37 +events=6 +frames=200
# driver: the C driver of sw/ through DPI-C (ita_test_driver_dpi.c with sw/ita_esw_drv.c,
# compiled by Verilator as C++) and the register header against the RTL packages.
top_ARGS_driver := $(TOP_COMMON_ARGS) +test=driver +seed=41 +frames=200
top_VFLAGS += dv/tb/top/ita_test_driver_dpi.c sw/ita_esw_drv.c -CFLAGS -I$(CURDIR)/sw \
  -CFLAGS -pthread -LDFLAGS -pthread
# routed: routed IPv4, IPv6 and MPLS frames mixed with bridged ones, TTL and hop-limit cases,
# no-route cases, route exceptions, dropped (phase A) and trapped (phase B).
top_ARGS_routed := $(TOP_COMMON_ARGS) +test=routed +seed=43 +frames=1200
# route_change: route changes under routed traffic, committed by pointer swap (root write).
top_ARGS_route_change := $(TOP_COMMON_ARGS) +test=route_change +seed=47 +changes=12
# mc_random: unicast, flood, group, mirror and copy-to-CPU traffic with back-pressure, pause.
top_ARGS_mc_random := $(TOP_COMMON_ARGS) +test=mc_random +seed=53 +frames=1500
# edits: egress tag push, pop, rewrite and MPLS push, swap, pop, byte for byte.
top_ARGS_edits := $(TOP_COMMON_ARGS) +test=edits +seed=59 +frames=800
# learning: unknown sources flood, learned, unicast; moves; aging removes idle entries.
top_ARGS_learning := $(TOP_COMMON_ARGS) +test=learning +seed=61
# counters: every counter table and the snapshot against the model after random runs.
top_ARGS_counters := $(TOP_COMMON_ARGS) +test=counters +seed=67 +frames=600
# shaper: measured queue and port shaper rates within the scheduler chapter's tolerance
# (MEASURE shaper_queue_rate_error, shaper_port_rate_error).
top_ARGS_shaper := $(TOP_COMMON_ARGS) +test=shaper +seed=71
$(foreach c,edge lab,$(foreach r,$(top_RUNS), \
  $(eval top_ARGS_$(r)_$(c) := +verilator+coverage+file+$(BUILD)/test/top_$(c)/$(r).dat)))

# The Edge-switch's performance targets, in the same build as the Edge-switch runs above.
top_RUNS_edge := line_rate line_rate_25g parser_burst mc_target incast dwrr
top_ARGS_line_rate := $(TOP_COMMON_ARGS) +test=line_rate +gap=zero +seed=13 +frames=20000
top_ARGS_line_rate_25g := $(TOP_COMMON_ARGS) +test=line_rate +gap=25g +seed=17 +frames=20000
top_ARGS_parser_burst := $(TOP_COMMON_ARGS) +test=parser_burst +seed=19 +burst_frames=400
# mc_target: port 0 receives 2,000 256-byte frames at line rate for a group of all eight
# ports (MEASURE mc_target_ingress_drops, mc_target_copies_lost).
top_ARGS_mc_target := $(TOP_COMMON_ARGS) +test=mc_target +seed=73 +frames=2000
# incast: ports 1-7 send 1,500-byte frames to port 0 at line rate, port 0 to ports 1-7
# (MEASURE incast_port0_idle_cycles, incast_lost_to_other_ports).
top_ARGS_incast := $(TOP_COMMON_ARGS) +test=incast +seed=79 +frames=120
# dwrr: eight DWRR queues of port 1, backlogged, byte shares over 20,000 frames
# (MEASURE dwrr_max_share_error); the longest run of the suite.
top_ARGS_dwrr := $(TOP_COMMON_ARGS) +test=dwrr +seed=83 +measure=20000 +max_cycles=6000000
$(foreach r,$(top_RUNS_edge), \
  $(eval top_ARGS_$(r)_edge := +verilator+coverage+file+$(BUILD)/test/top_edge/$(r).dat))
