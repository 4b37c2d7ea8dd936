# ============================================================================
# port_hold_cts.tcl : clock tree step of a unit whose input hold follows its tree
# ============================================================================
#
# Run by the flow after clock tree synthesis (POST_CTS_TCL) for a unit with
# SBR_HOLD_REF. The flow's own repair is skipped (SKIP_CTS_REPAIR_TIMING), so
# that setup and hold are repaired once, against minimum input delays measured
# on the built tree (constraints.sdc gives the rule). Repair and legalization
# then run as in the flow's clock tree step.

source $::env(SBR_ROOT)/syn/port_hold.tcl

set_propagated_clock [all_clocks]
estimate_parasitics -placement
sbr_port_hold_log

repair_timing_helper

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
