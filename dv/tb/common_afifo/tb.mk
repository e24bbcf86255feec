# Dual-clock FIFO ita_async_fifo: three parameter sets, each under the clock ratios of the
# block (core 625 MHz, port 390.625 MHz, control 200 MHz) in both directions and a close
# ratio, resets of either side or both at random times under traffic (reset lengths of 2 to 6
# cycles of the slower clock, the cell's minimum being 2), a writer that keeps writing through
# the resets, the writer limited by o_wfree alone (the FIFO full with its output register
# loaded), and resets of exactly the minimum length. The cell does not depend on the
# configuration: one configuration is enough.
AFIFO_RUNS := wfast rfast close ctrl_core core_ctrl reset_rfast reset_wfast reset_ctrl \
  reset_close fill_wfast fill_rfast reset_min through_wfast through_rfast through_ctrl
AFIFO_E := +verilator+error+limit+20
AFIFO_ARGS_wfast := $(AFIFO_E) +seed=1 +wclk_ps=1600 +rclk_ps=2560
AFIFO_ARGS_rfast := $(AFIFO_E) +seed=2 +wclk_ps=2560 +rclk_ps=1600
AFIFO_ARGS_close := $(AFIFO_E) +seed=3 +wclk_ps=1600 +rclk_ps=1650
AFIFO_ARGS_ctrl_core := $(AFIFO_E) +seed=4 +wclk_ps=5000 +rclk_ps=1600
AFIFO_ARGS_core_ctrl := $(AFIFO_E) +seed=5 +wclk_ps=1600 +rclk_ps=5000
AFIFO_ARGS_reset_rfast := $(AFIFO_E) +seed=6 +wclk_ps=2560 +rclk_ps=1600 +resets=40
AFIFO_ARGS_reset_wfast := $(AFIFO_E) +seed=7 +wclk_ps=1600 +rclk_ps=2560 +resets=40
AFIFO_ARGS_reset_ctrl := $(AFIFO_E) +seed=8 +wclk_ps=1600 +rclk_ps=5000 +resets=40
AFIFO_ARGS_reset_close := $(AFIFO_E) +seed=9 +wclk_ps=1600 +rclk_ps=1650 +resets=40
AFIFO_ARGS_fill_wfast := $(AFIFO_E) +seed=10 +wclk_ps=1600 +rclk_ps=2560 +fill
AFIFO_ARGS_fill_rfast := $(AFIFO_E) +seed=11 +wclk_ps=2560 +rclk_ps=1600 +fill +resets=10
AFIFO_ARGS_reset_min := $(AFIFO_E) +seed=12 +wclk_ps=1600 +rclk_ps=5000 +resets=40 \
  +rst_min=2 +rst_max=2
AFIFO_ARGS_through_wfast := $(AFIFO_E) +seed=13 +wclk_ps=1600 +rclk_ps=2560 +resets=40 \
  +through
AFIFO_ARGS_through_rfast := $(AFIFO_E) +seed=14 +wclk_ps=2560 +rclk_ps=1600 +resets=40 \
  +through +fill
AFIFO_ARGS_through_ctrl := $(AFIFO_E) +seed=15 +wclk_ps=5000 +rclk_ps=1600 +resets=40 \
  +through

define afifo_tb
TB_NAMES += $(1)
$(1)_TOP := ita_tb_common_afifo
$(1)_FILES := -F rtl/common/common.f -F dv/tb/common_afifo/files.f
$(1)_CFGS := edge
$(1)_RUNS := $(AFIFO_RUNS)
$(1)_VFLAGS := --timescale 1ps/1ps $(2)
$(foreach r,$(AFIFO_RUNS),$(eval $(1)_ARGS_$(r) := $(AFIFO_ARGS_$(r))))
endef

# 16 entries, each write visible at once
$(eval $(call afifo_tb,common_afifo,-GAW=4 -GPKT=0))
# 16 entries, packet mode (commit and rewind)
$(eval $(call afifo_tb,common_afifo_pkt,-GAW=4 -GPKT=1))
# 2 entries, packet mode: full most of the time, one-bit pointers
$(eval $(call afifo_tb,common_afifo_small,-GAW=1 -GPKT=1))
