# Exact-match engine testbench: ita_em alone, the bench acting as the resolver (lookups with
# their ingress port) and as CTL (table access); the engine's own learn engine and aging
# sweeper are checked through their events, interrupts and the lookups and reads they change.
TB_NAMES += em
em_TOP := ita_tb_em
em_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/em/em.f -F dv/tb/em/files.f
em_CFGS := edge lab
em_RUNS := smoke capacity raw order hash hash_vid reset learn notify age
em_ARGS_smoke := +test=smoke +seed=1 +stall_delay=3
em_ARGS_capacity := +test=capacity +seed=5 +stall_delay=4 +ops=3000
em_ARGS_raw := +test=raw +seed=9 +stall_delay=2 +trials=400
em_ARGS_hash := +test=hash +seed=13 +stall_delay=5 +keys=100000 +sets=15
em_ARGS_hash_vid := +test=hash +seed=19 +stall_delay=5 +keys=100000 +sets=48
em_ARGS_order := +test=order +seed=23 +stall_delay=3
em_ARGS_reset := +test=reset +seed=17 +stall_delay=1
em_ARGS_reset_edge := +resets=2
em_ARGS_reset_lab := +resets=5
em_ARGS_learn := +test=learn +seed=29 +stall_delay=3
em_ARGS_notify := +test=notify +seed=31 +stall_delay=2
em_ARGS_age := +test=age +seed=37 +stall_delay=3
em_VFLAGS := -Wno-fatal
