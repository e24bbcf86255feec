# Top-level testbench of Itasca-ESW: the whole switch (rtl/ita_esw.f) in ita_tb_top with the
# class-based environment (dv/env), the reference model (dv/model) and the tests of this
# folder, one test per run, selected by +test=NAME.
#   top      : both shipped configurations (the model's parse, random unicast, reset of every
#              domain, buffer exhaustion, idle latency, MAC table writes under traffic,
#              interrupts, single-domain resets); on the Edge-switch also its performance
#              targets (line_rate: 20,000 64-byte frames with tvalid held high; line_rate_25g:
#              the same with the 25GbE spacing; parser_burst: the ingress-FIFO burst)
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
  interrupts reset_domains
top_VFLAGS := --coverage-user --timescale 1ps/1ps
top_ARGS_model_parse := $(TOP_COMMON_ARGS) +test=model_parse +seed=3
top_ARGS_random_unicast := $(TOP_COMMON_ARGS) +test=random_unicast +seed=7 +frames=2000
top_ARGS_reset_traffic := $(TOP_COMMON_ARGS) +test=reset_traffic +seed=11 +frames=500 +resets=2
top_ARGS_buffer_exhaust := $(TOP_COMMON_ARGS) +test=buffer_exhaust +seed=29
top_ARGS_idle_latency := $(TOP_COMMON_ARGS) +test=idle_latency +seed=5 +samples=16
top_ARGS_table_writes := $(TOP_COMMON_ARGS) +test=table_writes +seed=23 +writes=40
top_ARGS_interrupts := $(TOP_COMMON_ARGS) +test=interrupts +seed=31 +frames=150
top_ARGS_reset_domains := $(TOP_COMMON_ARGS) +test=reset_domains +seed=37 +events=6 +frames=200
$(foreach c,edge lab,$(foreach r,$(top_RUNS), \
  $(eval top_ARGS_$(r)_$(c) := +verilator+coverage+file+$(BUILD)/test/top_$(c)/$(r).dat)))

# The Edge-switch's performance targets, in the same build as the Edge-switch runs above.
top_RUNS_edge := line_rate line_rate_25g parser_burst
top_ARGS_line_rate := $(TOP_COMMON_ARGS) +test=line_rate +gap=zero +seed=13 +frames=20000
top_ARGS_line_rate_25g := $(TOP_COMMON_ARGS) +test=line_rate +gap=25g +seed=17 +frames=20000
top_ARGS_parser_burst := $(TOP_COMMON_ARGS) +test=parser_burst +seed=19 +burst_frames=400
$(foreach r,$(top_RUNS_edge), \
  $(eval top_ARGS_$(r)_edge := +verilator+coverage+file+$(BUILD)/test/top_edge/$(r).dat))
