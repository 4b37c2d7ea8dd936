# ============================================================================
# pnr_check.tcl : routed-design sign-off checks at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/pnr_check.rpt
set out [open $report w]
set block [ord::get_db_block]

# Build and size
puts $out [format "build %s" $::env(SBR_BUILD)]
puts $out [format "revision %s" $::env(SBR_REVISION)]

set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master getType] in {CORE_SPACER CORE_WELLTAP} } {
    incr physical
  }
}
puts $out [format "instances %d" [llength [$block getInsts]]]
puts $out [format "macros %d" $macros]
puts $out [format "fill and tap cells %d" $physical]

# Slack per corner
foreach corner {WC BC} {
  foreach {check flag} {setup -max hold -min} {
    puts $out [format "%-2s %-5s worst slack %.3f ps" $corner $check \
      [sta::worst_slack $flag -corner $corner]]
  }
}

# Router violations, as counted by the detailed router after its last pass.
# A missing count leaves the line out, so the report reader fails the unit.
set metrics $::env(LOG_DIR)/5_2_route.json
if { [file exists $metrics] } {
  set json [open $metrics r]
  set text [read $json]
  close $json
  if { [regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $text -> violations] } {
    puts $out [format "router violations %d" $violations]
  }
}

# Signal nets with pins but no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out [format "unrouted nets %d" $unrouted]
close $out

puts [exec cat $report]
