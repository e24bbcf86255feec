# Header parser testbench: ita_prs driven directly on the core bus, checked against the scapy
# corpus and the reference model (see doc/testplan_front.rst). Both shipped configurations.
# Coverage data (--coverage-user) goes to $(BUILD)/test/prs_<cfg>/<run>.dat.
TB_NAMES += prs
prs_TOP := ita_tb_prs
prs_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/prs/prs.f \
             -F dv/common/files.f -F dv/tb/prs/files.f
prs_CFGS := edge lab
prs_RUNS := corpus random collide backpressure reset latency rate coll_stage
prs_VFLAGS := --coverage-user
prs_ARGS_corpus := +test=corpus +seed=1
prs_ARGS_random := +test=random +seed=7 +frames=2000
prs_ARGS_collide := +test=collide +seed=3 +frames=2000
prs_ARGS_backpressure := +test=backpressure +seed=5 +frames=1000
prs_ARGS_reset := +test=reset +seed=11 +frames=800
prs_ARGS_latency := +test=latency +seed=13
prs_ARGS_rate := +test=rate +seed=17 +frames=1200
prs_ARGS_coll_stage := +test=coll_stage +seed=19 +frames=40
$(foreach c,edge lab,$(foreach r,$(prs_RUNS), \
  $(eval prs_ARGS_$(r)_$(c) := +verilator+coverage+file+$(BUILD)/test/prs_$(c)/$(r).dat)))
