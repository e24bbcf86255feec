# Ingress aggregator testbench: MAC models in their rx clocks, CPU inject, core-bus checks
# (see doc/testplan_front.rst). Both shipped configurations; clock periods in ps by plusargs.
TB_NAMES += ing
ing_TOP := ita_tb_ing
ing_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/ing/ing.f \
             -F dv/common/files.f -F dv/tb/ing/files.f
ing_CFGS := edge lab
ing_RUNS := linerate ratio mixed mixed_slowrx overflow inject packer reset tbl reset_inj \
  reset_multi
ing_VFLAGS := --timescale 1ps/1ps
ing_ARGS_linerate := +test=linerate +seed=1 +frames=400
ing_ARGS_linerate_lab := +ports=2
ing_ARGS_ratio := +test=linerate +seed=2 +frames=300 +rx_ps=2000 +core_ps=1600 +ctrl_ps=4000
ing_ARGS_ratio_lab := +ports=2
ing_ARGS_mixed := +test=mixed +seed=3 +frames=150
ing_ARGS_mixed_slowrx := +test=mixed +seed=4 +frames=100 +rx_ps=3300 +core_ps=1900 +ctrl_ps=7000
ing_ARGS_overflow := +test=overflow +seed=5
ing_ARGS_inject := +test=inject +seed=6 +frames=100
ing_ARGS_packer := +test=packer +seed=7 +frames=40
ing_ARGS_reset := +test=reset +seed=8 +frames=80
ing_ARGS_tbl := +test=tbl +seed=9 +frames=40
ing_ARGS_reset_inj := +test=reset_inj +seed=10 +frames=60
ing_ARGS_reset_multi := +test=reset_multi +seed=12 +frames=25
