# Prefix-match engine testbench: ita_lpm alone, the bench acting as the resolver (one lookup key
# per cycle, honouring o_ta_stall as the top's result hold does) and as CTL (table access, a
# route programmer following the chapter's trie construction rules).
TB_NAMES += lpm
lpm_TOP := ita_tb_lpm
lpm_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/lpm/lpm.f -F dv/tb/lpm/files.f
lpm_CFGS := edge lab
lpm_RUNS := capacity update drain stall errors reset
lpm_ARGS_capacity := +test=capacity +seed=3
lpm_ARGS_update := +test=update +seed=7 +updates=40
lpm_ARGS_drain := +test=drain +seed=11
lpm_ARGS_stall := +test=stall +seed=13 +writes=60
lpm_ARGS_errors := +test=errors +seed=17
lpm_ARGS_reset := +test=reset +seed=19 +resets=3
lpm_VFLAGS := -Wno-fatal
