# Dispatcher testbench: ita_ped alone, the bench playing the queue manager and scheduler, the
# buffer manager's cell reads, the control unit, the event merge and the egress MACs
# (specification, chapter "Packet editor and dispatcher").
TB_NAMES += ped
ped_TOP := ita_tb_ped
ped_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f rtl/bm/ita_bm_pkg.sv -F rtl/ped/ped.f \
             -F dv/tb/ped/files.f
ped_CFGS := edge lab
ped_RUNS := smoke random ratio linerate txdis trap edit corpus reset reset_min
ped_ARGS_smoke := +test=smoke +seed=1 +frames=150
ped_ARGS_random := +test=random +seed=2 +frames=900
# The MAC ports on clocks of their own, 390.625 MHz down to 195 MHz.
ped_ARGS_ratio := +test=random +seed=3 +frames=600 +tx_mix
# Read holds in most cycles the 32-cycle gap allows (near the highest rate); the other runs
# but smoke take the default, 10 % per cycle once the gap allows one; smoke has none.
ped_ARGS_linerate := +test=linerate +seed=4 +frames=40 +hold_pct=75
ped_ARGS_txdis := +test=txdis +seed=5 +frames=500
ped_ARGS_trap := +test=trap +seed=6 +frames=300
# Random edit combinations against the bench's editor model, multicast copies, next-hop writes.
ped_ARGS_edit := +test=edit +seed=9 +frames=600
# The scapy corpus, then every frame length from 60 to the largest with the corpus's headers
# (Edge-switch: every length up to 60 + 4 core words, then every 7th and the largest, to keep
# the run short; +len_step=1 sweeps every length).
ped_ARGS_corpus := +test=corpus +seed=10
ped_ARGS_corpus_edge := +len_step=7
ped_ARGS_reset := +test=reset +seed=7 +frames=200
# Every reset at the shortest length the integration chapter allows (two ctrl_clk cycles).
ped_ARGS_reset_min := +test=reset +seed=8 +frames=200 +core_rst_min=7 +core_rst_max=7 \
  +port_rst_max=1
ped_VFLAGS := --timescale 1ps/1ps -Wno-fatal
