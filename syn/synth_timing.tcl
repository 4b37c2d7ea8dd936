# ============================================================================
# synth_timing.tcl : slow-corner timing of the synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Buffer high-fanout nets by gain, as the layout flow would, so the report
# shows logic depth rather than unbuffered fanout
repair_design -pre_placement

# Resets have no buffer tree before placement, so recovery and removal are
# left to the layout run and only data pins are timed here
set sta_recovery_removal_checks_enabled 0

set corner  WC
set report  $::env(REPORTS_DIR)/synth_timing.rpt
set details $::env(REPORTS_DIR)/synth_timing_paths.rpt
set period  [get_property [get_clocks clk] period]

# ============================================================================
# Endpoint groups
# ============================================================================

set inputs    [lsearch -inline -all -not -exact [all_inputs] [get_ports -quiet clk]]
set outputs   [all_outputs]
set reg_data  [all_registers -data_pins]
set reg_clock [all_registers -clock_pins]
set macros    [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]

set groups [list \
  in2reg  [list -from $inputs -to $reg_data] \
  reg2reg [list -from $reg_clock -to $reg_data] \
  reg2out [list -from $reg_clock -to $outputs] \
  in2out  [list -from $inputs -to $outputs]]

if { [llength $macros] > 0 } {
  set macro_in  [get_pins -of_objects $macros -filter "direction == input"]
  set macro_out [get_pins -of_objects $macros -filter "direction == output"]
  lappend groups reg2macro [list -to $macro_in]
  lappend groups macro2any [list -through $macro_out]
}

# ============================================================================
# Input-to-output paths
# ============================================================================

# Bits of one port share a line, keyed by the name without its indices
proc port_bus {name} {
  if { ![regexp {^([A-Za-z_][A-Za-z0-9_$]*)(\[[0-9]+\])*$} $name -> bus] } {
    error "synth_timing: cannot read port name '$name'"
  }
  return $bus
}

set in_buses [dict create]
foreach port $inputs {
  dict lappend in_buses [port_bus [get_full_name $port]] $port
}

# Worst path to every output bit, then the worst per input bus
set through_args [list -corner $corner -path_delay max -endpoint_path_count 1 \
  -group_path_count [llength $outputs]]
set reached [dict create]
foreach path [find_timing_paths -from $inputs -to $outputs {*}$through_args] {
  set end [get_property $path endpoint]
  dict set reached [get_full_name $end] $end
}

set through [dict create]
set covered [dict create]
if { [dict size $reached] > 0 } {
  set ends [dict values $reached]
  dict for {in_bus ports} $in_buses {
    foreach path [find_timing_paths -from $ports -to $ends {*}$through_args] {
      set start [get_full_name [get_property $path startpoint]]
      set end   [get_full_name [get_property $path endpoint]]
      if { [port_bus $start] ne $in_bus || ![dict exists $reached $end] } {
        error "synth_timing: path $start -> $end is not from $in_bus to an output"
      }
      set key   [list $in_bus [port_bus $end]]
      set slack [get_property $path slack]
      if { ![string is double -strict $slack] } {
        error "synth_timing: slack '$slack' of $start -> $end is not a number"
      }
      if { ![dict exists $through $key] || $slack < [dict get $through $key] } {
        dict set through $key $slack
      }
      dict set covered $end 1
    }
  }
}
if { [dict size $covered] != [dict size $reached] } {
  error "synth_timing: [dict size $reached] outputs reached from inputs but\
    [dict size $covered] traced to an input bus"
}

set through_rows [list]
dict for {key slack} $through {
  lappend through_rows [list {*}$key $slack]
}
set through_rows [lsort -real -index 2 $through_rows]

# ============================================================================
# Reports
# ============================================================================

set out [open $report w]
puts $out [format "design  %s" [current_design]]
puts $out [format "corner  %s" $corner]
puts $out [format "period  %.1f ps" $period]
puts $out [format "cells   %d" [llength [get_cells -hierarchical *]]]
puts $out [format "macros  %d" [llength $macros]]
puts $out ""
puts $out [format "%-10s %12s %12s  %s" group "slack (ps)" "stage (ps)" "startpoint -> endpoint"]

set detail_args [list -corner $corner -path_delay max -format full -fields {fanout cap slew} \
  -digits 1]
exec rm -f $details

foreach {name group} $groups {
  if { [lsearch -exact $group {}] >= 0 } {
    puts $out [format "%-10s %12s %12s" $name - -]
    continue
  }
  set paths [find_timing_paths {*}$group -corner $corner -path_delay max -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts $out [format "%-10s %12s %12s" $name - -]
    continue
  }
  set path  [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  puts $out [format "%-10s %12.1f %12.1f  %s -> %s" $name $slack [expr {$period - $slack}] \
    $start $end]
  report_checks {*}$group {*}$detail_args >> $details
}

puts $out ""
puts $out [format "total negative slack %.1f ps" \
  [sta::total_negative_slack -max -corner $corner]]
puts $out [format "worst setup slack %.3f ps" [sta::worst_slack -max -corner $corner]]

puts $out ""
puts $out [format "%-10s %12s %12s  %s" ports "slack (ps)" "stage (ps)" "input -> output"]
foreach row $through_rows {
  lassign $row in_bus out_bus slack
  puts $out [format "%-10s %12.1f %12.1f  %s -> %s" in2out $slack [expr {$period - $slack}] \
    $in_bus $out_bus]
}
if { [llength $through_rows] == 0 } {
  puts $out [format "%-10s %12s %12s" in2out - -]
}
close $out

puts [exec cat $report]
