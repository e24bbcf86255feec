# Counter engine ita_obs alone: events on every source of the event bus, table accesses,
# counter model written from the chapter "Observability unit: counter engine".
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
# The worst-case access latency of the chapter "Observability unit: counter engine": as many
# deferred events as the pattern allows before an access, per table; 24 + V and the table's
# figure.
obs_ARGS_worst_latency := +test=worst +seed=13 +max_cycles=400000
