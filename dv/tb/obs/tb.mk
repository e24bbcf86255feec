# Counter engine ita_obs alone: events on every source of the event bus, table accesses,
# counter model written from the chapter "Observability unit".
TB_NAMES += obs
obs_TOP := ita_tb_obs
obs_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/obs/obs.f -F dv/tb/obs/files.f
obs_CFGS := edge lab
obs_RUNS := random random2 carry latency err_latency starve deferred deferred2 worst_latency
obs_VFLAGS := --timescale 1ps/1ps
obs_ARGS_random := +test=random +seed=1 +accesses=1500
obs_ARGS_random2 := +test=random +seed=21 +accesses=1500
obs_ARGS_carry := +test=carry +seed=3
# The documented latencies: answer in cycle 8 without events, at most 26 cycles under full
# load (CLAIM_WAIT + 10).
obs_ARGS_latency := +test=latency +seed=4
# Error answers in the cycle after the request (chapter "Observability unit: counter
# engine", Access rules).
obs_ARGS_err_latency := +test=err_latency +seed=6
# Accesses under an event in every cycle on every source for longer than TA_TIMEOUT: the
# bounded wait of the chapter "Interfaces between units": each access answered well within
# TA_TIMEOUT.
obs_ARGS_starve := +test=starve +seed=5
# Accesses that find their own counter entry holding a deferred event (claimed under a
# full-rate burst), event-then-access and access-then-event on that entry in consecutive
# cycles; exact issue cycles and values.
obs_ARGS_deferred := +test=deferred +seed=11 +scenarios=60 +max_cycles=400000
obs_ARGS_deferred2 := +test=deferred +seed=12 +scenarios=60 +max_cycles=400000
# The worst-case access latency of the chapter "Observability unit": as many
# deferred events as the pattern allows before an access, per table; 24 + V and the table's
# figure.
obs_ARGS_worst_latency := +test=worst +seed=13 +max_cycles=400000
# The atomic snapshot (chapter "Observability unit", Snapshot): events on every class in every
# cycle, snapshot reads of all seven counter tables against the model at the snapshot cycle,
# live reads counting on, replaced requests, COUNT and TS, reset.
obs_RUNS += snapshot snapshot2
obs_ARGS_snapshot := +test=snapshot +seed=31 +rounds=12 +max_cycles=2000000
obs_ARGS_snapshot2 := +test=snapshot +seed=32 +rounds=12 +max_cycles=2000000
# Occupancy watermarks per queue and of the buffer, read and read-and-clear, against random
# occupancy traces (chapter "Observability unit", TBL_OBS_WM).
obs_RUNS += wm wm2
obs_ARGS_wm := +test=wm +seed=41 +cycles=20000
obs_ARGS_wm2 := +test=wm +seed=42 +cycles=20000
# Latency histograms: one dequeue per cycle, latencies on and around the bin edges, edge sets
# written through TBL_OBS_CTRL, 64-bit bins (chapter "Observability unit", Latency histograms).
obs_RUNS += hist hist2
obs_ARGS_hist := +test=hist +seed=51 +phase_cycles=3000
obs_ARGS_hist2 := +test=hist +seed=52 +phase_cycles=3000
# Packet tracer (chapter "Packet tracer"): records on the eleven taps one at a time and in
# bursts on all stages in the same cycles, stop and wrap modes, LOST_FULL and LOST_BUSY,
# clear, EN, every slot read back, the interrupt.
obs_RUNS += trace trace2
obs_ARGS_trace := +test=trace +seed=61
obs_ARGS_trace2 := +test=trace +seed=62
# Capture buffer (chapter "Observability unit", Capture buffer): synthetic parse results, cell
# words and joins; match and mask triggers, one-shot and wrap, records' metadata and bytes,
# the counter freeze, the interrupt.
obs_RUNS += cap cap2
obs_ARGS_cap := +test=cap +seed=71
obs_ARGS_cap2 := +test=cap +seed=72
obs_ARGS_cap_lab := +rounds=6
obs_ARGS_cap2_lab := +rounds=6
# Events on every class in every cycle during the counter sweep after the reset and after
# resets applied under events (chapter "Observability unit", Init): every entry of every
# counter table read exactly against the bench's model once each sweep is done.
obs_RUNS += sweep_events
obs_ARGS_sweep_events := +test=sweep_events +seed=81
