# Buffer manager, multicast replicator and queue manager testbench: ita_bm, ita_mcr and ita_qm
# together, the bench playing the parser, resolver, scheduler, dispatcher and table-access
# master (specification, chapters "Buffer manager", "Multicast replicator" and "Queue
# manager").
TB_NAMES += bmqm
bmqm_TOP := ita_tb_bmqm
bmqm_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/bm/bm.f -F rtl/qm/qm.f \
              -F rtl/mcr/mcr.f -F dv/tb/bmqm/files.f
bmqm_CFGS := edge lab
bmqm_RUNS := smoke random sameq exhaust errors reset bank claim mcast adm bound \
  errors_mc exhaust_mc reset_mc rate reserve
bmqm_ARGS_smoke := +test=smoke +seed=1 +frames=300 +check_mcr_init
bmqm_ARGS_random := +test=random +seed=7
bmqm_ARGS_random_lab := +frames=2000
# Edge-switch needs more frames since the dispatcher model honours the read hold (its read
# timing moved): with 2,000 it missed the goal "same-cycle enqueue and dequeue on an empty and
# a one-packet queue" (no case on a one-packet queue).
bmqm_ARGS_random_edge := +frames=3000
bmqm_ARGS_sameq := +test=sameq +seed=3 +frames=6
bmqm_ARGS_exhaust := +test=exhaust +seed=5 +frames=600
bmqm_ARGS_errors := +test=errors +seed=11 +frames=800
bmqm_ARGS_reset := +test=reset +seed=13 +frames=400
bmqm_ARGS_bank := +test=bank +seed=23 +frames=300
# A table cell read under a read of its bank in every cycle, before and after a claim; the read
# after a claim needs BM's read hold (test plan, buffer-manager chapter, run claim).
bmqm_ARGS_claim := +test=claim +seed=29 +frames=0
# Multicast: random groups, mirror and copy-to-CPU copies against the replicator model
# (test plan, buffer-manager chapter, run mcast); admission with the dynamic thresholds
# (run adm); the wait bounds under an unbroken stream of cell reads (run bound); and the
# error, exhaustion and reset runs with multicast kinds among their frames.
bmqm_ARGS_mcast := +test=mcast +seed=31 +frames=1500 +mc_pct=50
bmqm_ARGS_adm := +test=adm +seed=37 +frames=0
bmqm_ARGS_bound := +test=bound +seed=41 +frames=300 +mc_pct=30
bmqm_ARGS_errors_mc := +test=errors +seed=43 +frames=600 +mc_pct=40
bmqm_ARGS_exhaust_mc := +test=exhaust +seed=47 +frames=600 +mc_pct=40
bmqm_ARGS_reset_mc := +test=reset +seed=53 +frames=400 +mc_pct=40
# The write rate under reads of one bank in 55 % and 70 % of the cycles: one core word per
# cycle taken at the input (run rate); half the buffer's cells held by live multicast frames,
# with unicast frames behind them, the join never waiting (run reserve). Test plan,
# buffer-manager chapter.
bmqm_ARGS_rate := +test=rate +seed=61 +frames=0
bmqm_ARGS_reserve := +test=reserve +seed=67 +frames=200
bmqm_VFLAGS := -Wno-fatal

# The same bench on Lab-min with a pool of 16 packet descriptors (fewer than the 256 cells),
# the only way to reach DROP_NO_DESCRIPTOR: in both shipped configurations every enqueued
# frame holds a cell, and there are as many descriptors as cells.
TB_NAMES += bmqm_pd
bmqm_pd_TOP := ita_tb_bmqm
bmqm_pd_FILES := $(bmqm_FILES)
bmqm_pd_CFGS := lab
bmqm_pd_RUNS := exhaust random mcast
bmqm_pd_ARGS_exhaust := +test=exhaust +seed=17 +frames=400
bmqm_pd_ARGS_random := +test=random +seed=19 +frames=1000
# Copies that find no free descriptor (per-copy DROP_NO_DESCRIPTOR, mc_qdrop and mc_drop).
bmqm_pd_ARGS_mcast := +test=mcast +seed=59 +frames=800 +mc_pct=60
bmqm_pd_VFLAGS := -Wno-fatal +define+ITA_TB_NPDS=16
