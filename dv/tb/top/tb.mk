# Top-level testbench of Itasca-ESW: the whole switch (rtl/ita_esw.f) in ita_tb_top with the
# class-based environment (dv/env), the reference model (dv/model) and the tests of this
# folder, one test per run, selected by +test=NAME.
#   top      : both shipped configurations (the model's parse, random unicast, reset of every
#              domain, buffer exhaustion, idle latency, MAC table writes under traffic,
#              interrupts, single-domain resets); on the Edge-switch also its performance
#              targets (line_rate: 20,000 64-byte frames with tvalid held high; line_rate_25g:
#              the same with the 25GbE spacing; parser_burst: the ingress-FIFO burst;
#              mc_target, incast, dwrr: the multicast, incast and DWRR targets); incast
#              and dwrr run in Lab-min too; slow_port (both): a slow, oversubscribed port under
#              the admission thresholds' reset state; flood_order (both): arrival order of
#              copies and unicast frames of one ingress port; queue_cells (Edge-switch): a
#              queue's cell count past 32,767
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
  table_range \
  interrupts reset_domains driver routed route_change mc_random mc_random_s2 \
  mc_random_s3 mc_random_mircpu edits learning counters shaper \
  trace capture obs_exact trace_copies cap_join slow_port flood_order
top_VFLAGS := --coverage-user --timescale 1ps/1ps
top_ARGS_model_parse := $(TOP_COMMON_ARGS) +test=model_parse +seed=3
top_ARGS_random_unicast := $(TOP_COMMON_ARGS) +test=random_unicast +seed=7 +frames=2000
top_ARGS_reset_traffic := $(TOP_COMMON_ARGS) +test=reset_traffic +seed=11 +frames=500 +resets=2
top_ARGS_buffer_exhaust := $(TOP_COMMON_ARGS) +test=buffer_exhaust +seed=29
top_ARGS_idle_latency := $(TOP_COMMON_ARGS) +test=idle_latency +seed=5 +samples=16
top_ARGS_table_writes := $(TOP_COMMON_ARGS) +test=table_writes +seed=23 +writes=40
# table_range: every indexed table's size as its chapter gives it (last entry answered, first
# index past the end refused) through the AXI4-Lite table-access window.
top_ARGS_table_range := $(TOP_COMMON_ARGS) +test=table_range +seed=97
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
# mc_random_s2, mc_random_s3: the same test with two more seeds.
top_ARGS_mc_random_s2 := $(TOP_COMMON_ARGS) +test=mc_random +seed=101 +frames=1500
top_ARGS_mc_random_s3 := $(TOP_COMMON_ARGS) +test=mc_random +seed=103 +frames=1500
# mc_random_mircpu: the same with the mirror port on the CPU port (a frame's list entry and
# mirror copy leave the CPU port with the same bytes from two queues).
top_ARGS_mc_random_mircpu := $(TOP_COMMON_ARGS) +test=mc_random +seed=107 +frames=1500 +mir_cpu
# edits: egress tag push, pop, rewrite and MPLS push, swap, pop, byte for byte.
top_ARGS_edits := $(TOP_COMMON_ARGS) +test=edits +seed=59 +frames=800
# learning: unknown sources flood, learned, unicast; moves; aging removes idle entries.
top_ARGS_learning := $(TOP_COMMON_ARGS) +test=learning +seed=61
# counters: every counter table and the snapshot against the model after random runs, a
# storm of one-beat runts, and a congestion phase reconciled with the frames lost.
top_ARGS_counters := $(TOP_COMMON_ARGS) +test=counters +seed=67 +frames=600
# trace: traced inject frames of every kind (bridged, flooded, routed, multicast, trapped,
# dropped at the resolver, at admission, at the replicator; directed) under background
# traffic; every record read back against the model's; stop, full and wrap modes; interrupt.
top_ARGS_trace := $(TOP_COMMON_ARGS) +test=trace +seed=89 +batches=6
# capture: random trigger words under random traffic, one-shot and wrap rounds, every entry
# read back against the model's frames; the counter freeze at the trigger frame; interrupt.
top_ARGS_capture := $(TOP_COMMON_ARGS) +test=capture +seed=97
# obs_exact: queue watermarks and latency histogram bins against the model's own cycle
# counts: frames held by pause (every watermark exact, the buffer's too), then random congested
# traffic with programmed edges (ascending, then out of order) and reads, clear-reads and
# snapshots under traffic, an incast with reads of the queues being dequeued; every watermark
# and bin exact at quiescence.
top_ARGS_obs_exact := $(TOP_COMMON_ARGS) +test=obs_exact +seed=109
# trace_copies: traced frames of the most copies (a group of every port, the longest list,
# mirror and CPU copies) back to back, every record against the model, LOST_BUSY 0, slot
# order; a traced frame not held behind a copy waiting at a paused port.
top_ARGS_trace_copies := $(TOP_COMMON_ARGS) +test=trace_copies +seed=113
# cap_join: the capture buffer with many matching frames waiting for their join (bursts of
# short frames, half to a group whose copies back up the replicator): every entry against the
# model, NOREC_SLOT 0, no gap in SEQ; wrap, one-shot, and a trigger changed in flight.
top_ARGS_cap_join := $(TOP_COMMON_ARGS) +test=cap_join +seed=127
# shaper: measured queue and port shaper rates within the scheduler chapter's tolerance
# (MEASURE shaper_queue_rate_error, shaper_port_rate_error).
top_ARGS_shaper := $(TOP_COMMON_ARGS) +test=shaper +seed=71
# slow_port: one slow MAC port (20 % ready, long pauses) offered several ports' worth of
# traffic while the others carry traffic, admission at its reset state: no frame to another
# port lost, the slow port's excess dropped by admission and counted
# (MEASURE slow_port_admission_drops, slow_port_lost_to_other_ports).
top_ARGS_slow_port := $(TOP_COMMON_ARGS) +test=slow_port +seed=131
# early_drops: frames on every MAC port from the first receive cycle after all resets are
# released, and again after a core reset applied under traffic, until well before init done:
# each counted once as DROP_RX_DISABLED, every counter against the model, IRQ_STATUS.
top_RUNS += early_drops
top_ARGS_early_drops := $(TOP_COMMON_ARGS) +test=early_drops +seed=137
# inject_runt: inject frames that end on the inject header's second beat (DROP_RUNT, 0 bytes)
# and the controls (header's first beat: DROP_INJECT_HEADER; short payloads: DROP_RUNT).
top_RUNS += inject_runt
top_ARGS_inject_runt := $(TOP_COMMON_ARGS) +test=inject_runt +seed=139
# flood_order: port 0 sends 120 frames with tvalid held high, flooded (a flood group naming
# ports 2 to NPORTS - 1 twice, then port 1) and unicast to a station on port 1 in turn; then a
# destination written while its frames flow, a mirror flag cleared while they flow, and the
# first traffic again, the last two with another port's frames keeping the replicator busy:
# every frame leaves in arrival order per ingress port and egress queue, unicast and copies
# alike (MEASURE flood_order_inversions).
top_ARGS_flood_order := $(TOP_COMMON_ARGS) +test=flood_order +seed=137 +frames=120
$(foreach c,edge lab,$(foreach r,$(top_RUNS), \
  $(eval top_ARGS_$(r)_$(c) := +verilator+coverage+file+$(BUILD)/test/top_$(c)/$(r).dat)))

# obs_exact on the Edge-switch with fewer frames (its 72 queues' table reads dominate the run)
top_ARGS_obs_exact_edge += +frames=300 +fill=100 +incast=60

# The Edge-switch's performance targets, in the same build as the Edge-switch runs above.
top_RUNS_edge := line_rate line_rate_25g parser_burst mc_target incast dwrr queue_cells
top_ARGS_line_rate := $(TOP_COMMON_ARGS) +test=line_rate +gap=zero +seed=13 +frames=20000
top_ARGS_line_rate_25g := $(TOP_COMMON_ARGS) +test=line_rate +gap=25g +seed=17 +frames=20000
top_ARGS_parser_burst := $(TOP_COMMON_ARGS) +test=parser_burst +seed=19 +burst_frames=400
# mc_target: port 0 receives 2,000 256-byte frames at line rate for a group of all eight
# ports (MEASURE mc_target_ingress_drops, mc_target_copies_lost).
top_ARGS_mc_target := $(TOP_COMMON_ARGS) +test=mc_target +seed=73 +frames=2000
# incast: ports 1-7 send 1,500-byte frames to port 0 at line rate, port 0 to ports 1-7
# (Lab-min: ports 1-3 at 3/5 of line rate, port 0 at line rate)
# (MEASURE incast_port0_idle_cycles, incast_lost_to_other_ports).
top_ARGS_incast := $(TOP_COMMON_ARGS) +test=incast +seed=79 +frames=120
# dwrr: the DWRR queues of port 1 (eight; Lab-min four), backlogged, byte shares over
# 20,000 frames (MEASURE dwrr_max_share_error); the longest run of the suite.
top_ARGS_dwrr := $(TOP_COMMON_ARGS) +test=dwrr +seed=83 +measure=20000 +max_cycles=6000000
# queue_cells: 16 frames of 9,000 bytes to a group of 16 list entries for one paused port,
# twice (ALPHA 0, then alpha 8), each with a probe frame under a threshold: 36,096 cells in one
# queue; TBL_QM_QUEUE, the watermarks and admission follow the occupancy, then every copy is
# delivered (MEASURE queue_cells_highest_occupancy). Edge-switch only: a Lab-min queue holds
# at most 256 descriptors of 32 cells, 8,192 cells.
top_ARGS_queue_cells := $(TOP_COMMON_ARGS) +test=queue_cells +seed=139
$(foreach r,$(top_RUNS_edge), \
  $(eval top_ARGS_$(r)_edge := +verilator+coverage+file+$(BUILD)/test/top_edge/$(r).dat))

# incast and dwrr in Lab-min too, with the offered load chosen from its configuration (the
# tests' headers): incast with ports 1-3 paced within what its core carries, dwrr over its four
# queues; same plusargs and pass criteria as the Edge-switch runs.
top_RUNS_lab := incast dwrr
$(foreach r,$(top_RUNS_lab), \
  $(eval top_ARGS_$(r)_lab := +verilator+coverage+file+$(BUILD)/test/top_lab/$(r).dat))

# The longest runs, started first by make -j (the Makefile's TEST_FIRST): the Edge-switch's
# dwrr is the longest chain of the suite (its build, then about 1.2 ms of simulated time);
# queue_cells runs about 2 ms of simulated time, most of it two ports draining 2.3 MB each.
top_FIRST := edge/dwrr edge/queue_cells lab/dwrr edge/line_rate edge/line_rate_25g edge/reset_traffic \
  edge/random_unicast edge/buffer_exhaust edge/driver edge/idle_latency
