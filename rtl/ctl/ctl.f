ita_regs_pkg.sv
ita_ctl_pkg.sv
ita_ctl_axi.sv
ita_ctl_ts.sv
ita_ctl_irq.sv
ita_ctl_ta.sv
ita_ctl_regs.sv
ita_ctl.sv
