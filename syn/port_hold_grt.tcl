# ============================================================================
# port_hold_grt.tcl : global route step of a unit whose input hold follows its tree
# ============================================================================
#
# Run by the flow before global routing (PRE_GLOBAL_ROUTE_TCL) for a unit with
# SBR_HOLD_REF. The step's repair runs on parasitics of the global routes, and
# the clock tree latencies move there from the estimate after clock tree
# synthesis, so the minimum input delays are measured again on those
# parasitics just before that repair. The flow's repair_timing_helper is
# wrapped for this, as the stock step has no hook between its parasitics
# estimate and its repair.

source $::env(SBR_ROOT)/syn/port_hold.tcl

rename repair_timing_helper sbr_flow_repair_timing_helper

proc repair_timing_helper { args } {
  sbr_port_hold_log
  sbr_flow_repair_timing_helper {*}$args
}
