# Hold repair of the unit flow (PRE_CTS_TCL and PRE_GLOBAL_ROUTE_TCL of syn/unit/config.mk):
# the flow's timing repair helper with the resizer's limit on inserted buffers raised from its
# default of 20 percent of the instances to 100 percent.
#
# Why: every data input of a unit has a minimum input delay of 0 against the ideal clock
# (syn/unit/ita_unit.sdc), so an input path that ends at a register and is shorter than the
# unit's clock insertion delay is a hold violation, which the repair fixes with delay
# buffers. On a unit with few cells beside its RAM macros (the prefix engine of Lab-min:
# 3,635 cells, 23 macros, a deep clock tree to the macros) those buffers pass the default
# limit, at which the resizer stops the flow with an error (RSZ-0060). The buffers stay in the
# unit's cell count and area, and every figure of the layout is taken with them.
if {[info procs ita_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper ita_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    ita_flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
