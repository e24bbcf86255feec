# Common cells without a bench of their own (skid buffer, RAM-backed FIFO as a queue and as a
# free list, handshake synchronizer under the block's clock ratios with resets, RAM wrappers,
# reset and two-flop synchronizers). The cells do not depend on the configuration: one
# configuration is enough.
TB_NAMES += common_cells
common_cells_TOP := ita_tb_common_cells
common_cells_FILES := -F rtl/common/common.f -F dv/tb/common_cells/files.f
common_cells_CFGS := edge
common_cells_RUNS := skid ram_fifo ram_fifo_fill cdc_wfast cdc_rfast cdc_close cdc_ctrl_core \
  cdc_core_ctrl rams sync
common_cells_VFLAGS := --timescale 1ps/1ps
common_cells_ARGS_skid := +test=skid +seed=1 +cycles=40000
common_cells_ARGS_ram_fifo := +test=ram_fifo +seed=2 +cycles=40000
common_cells_ARGS_ram_fifo_fill := +test=ram_fifo_fill +seed=3 +cycles=40000
common_cells_ARGS_cdc_wfast := +test=cdc +seed=4 +wclk_ps=1600 +rclk_ps=2560 +resets=30
common_cells_ARGS_cdc_rfast := +test=cdc +seed=5 +wclk_ps=2560 +rclk_ps=1600 +resets=30
common_cells_ARGS_cdc_close := +test=cdc +seed=6 +wclk_ps=1600 +rclk_ps=1650 +resets=30
common_cells_ARGS_cdc_ctrl_core := +test=cdc +seed=7 +wclk_ps=5000 +rclk_ps=1600 +resets=30
common_cells_ARGS_cdc_core_ctrl := +test=cdc +seed=8 +wclk_ps=1600 +rclk_ps=5000 +resets=30
common_cells_ARGS_rams := +test=rams +seed=9 +wclk_ps=1600 +rclk_ps=2560
common_cells_ARGS_sync := +test=sync +seed=10 +rclk_ps=2560
