# Egress scheduler testbench: ita_sch alone, the bench playing the queue manager (occupancy and
# dequeue responses with frame lengths), the dispatcher (credits, pause) and the table-access
# master (specification, chapter "Egress scheduler").
TB_NAMES += sch
sch_TOP := ita_tb_sch
sch_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/sch/sch.f -F dv/tb/sch/files.f
sch_CFGS := edge lab
sch_RUNS := smoke dwrr spdwrr shaper pause credits corner tables errors reset random
sch_ARGS_smoke := +test=smoke +seed=1 +cycles=20000
sch_ARGS_dwrr := +test=dwrr +seed=3 +frames=20000
sch_ARGS_spdwrr := +test=spdwrr +seed=5 +cycles=60000
sch_ARGS_shaper := +test=shaper +seed=7 +cycles=1200000
sch_ARGS_pause := +test=pause +seed=9 +cycles=60000
sch_ARGS_credits := +test=credits +seed=11 +cycles=60000
sch_ARGS_corner := +test=corner +seed=13
sch_ARGS_tables := +test=tables +seed=15 +cycles=60000
sch_ARGS_errors := +test=errors +seed=17
sch_ARGS_reset := +test=reset +seed=19 +cycles=40000
sch_ARGS_random := +test=random +seed=21 +cycles=150000
sch_VFLAGS := -Wno-fatal
