# The formal wrappers of dv/formal (ita_rr_arb, ita_credit_cnt, ita_sync_fifo, ita_skid_buf,
# ita_async_fifo, ita_ram_fifo, ita_ta_front) run as concurrent SVA in Verilator, beside the same properties restated with implications,
# with random stimulus that keeps their assumptions. The cells do not depend on the
# configuration: one configuration is enough.
TB_NAMES += common_fv
common_fv_TOP := ita_tb_common_fv
common_fv_FILES := -F rtl/common/common.f -F dv/tb/common_fv/files.f
common_fv_CFGS := edge
common_fv_RUNS := random random2
common_fv_VFLAGS := --timescale 1ps/1ps
common_fv_ARGS_random := +seed=3 +cycles=300000
common_fv_ARGS_random2 := +seed=17 +cycles=300000
