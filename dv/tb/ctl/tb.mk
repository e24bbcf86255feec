# Control unit ita_ctl alone: AXI4-Lite master, table-access responder model, interrupt
# events; register model written from the chapter "Registers".
TB_NAMES += ctl
ctl_TOP := ita_tb_ctl
ctl_FILES := -F rtl/pkg/pkg.f -F rtl/common/common.f -F rtl/ctl/ctl.f -F dv/tb/ctl/files.f
ctl_CFGS := edge lab
ctl_RUNS := regs ta irq axi ts random random2 reset reset_random ta_b2b reset_ctrl_ta \
  ta_hold ta_hold2
ctl_VFLAGS := --timescale 1ps/1ps
ctl_ARGS_regs := +test=regs +seed=1
ctl_ARGS_ta := +test=ta +seed=2
ctl_ARGS_irq := +test=irq +seed=3
ctl_ARGS_axi := +test=axi +seed=8
ctl_ARGS_ts := +test=ts +seed=9
ctl_ARGS_random := +test=random +seed=4 +ops=800
ctl_ARGS_random2 := +test=random +seed=41 +ops=800
ctl_ARGS_reset := +test=reset +seed=5
ctl_ARGS_reset_random := +test=reset_random +seed=10 +epochs=12
# Late or spurious answers in the cycle right before the real one (legal on the bus: two units
# answering in consecutive cycles): the old-tag answer is ignored, the access ends with the
# real one.
ctl_ARGS_ta_b2b := +test=ta +seed=6 +b2b
# A control-domain reset while a TA_CTRL write waits for its answer: the next request is
# served, never answered with the outcome of the access from before the reset.
ctl_ARGS_reset_ctrl_ta := +test=reset +seed=7 +ctrl_ta_reset +verilator+error+limit+10
# A control-domain reset (two to six control cycles) while a table access is open, and a
# TA_CTRL write right after it: the write starts after the old access ends and is answered
# with its own outcome; the old access's outcome in TA_STATUS, TA_RDATA and IRQ_STATUS.
ctl_ARGS_ta_hold := +test=ta_hold +seed=12 +iters=30
ctl_ARGS_ta_hold2 := +test=ta_hold +seed=13 +iters=30
