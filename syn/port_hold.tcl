# ============================================================================
# port_hold.tcl : minimum input delays that follow the unit's own clock tree
# ============================================================================
#
# The rule and its reason are given in constraints.sdc. This file measures the
# tree and sets the delays: constraints.sdc calls sbr_port_hold_apply when it
# is read (ideal clocks, so the delay is zero), port_hold_cts.tcl calls it once
# the clock tree is built, port_hold_grt.tcl on the globally routed design, and
# pnr_check.tcl on the routed design. Any latency that cannot be read stops
# the caller with an error.

# Clock pin of the reference flop: SBR_HOLD_REF names a one-bit register of
# the RTL, and Yosys names its flop after it with the flop type appended
proc sbr_port_hold_ref_pin {} {
  set pin [get_pins -quiet "$::env(SBR_HOLD_REF)\$_*/CLK"]
  if { [llength $pin] != 1 } {
    error "port hold: [llength $pin] clock pins match reference register $::env(SBR_HOLD_REF)"
  }
  return $pin
}

# Text of one report command; a command that fails stops the caller
proc sbr_port_hold_report {args} {
  sta::redirect_string_begin
  set failed [catch { {*}$args } msg]
  set text [sta::redirect_string_end]
  if { $failed } {
    error "port hold: [lindex $args 0]: $msg"
  }
  return $text
}

# Earliest and latest clock latency over every sink of clk at one corner,
# with the sink pins, as {earliest latest earliest_pin latest_pin}
proc sbr_port_hold_tree {corner} {
  set text [sbr_port_hold_report report_clock_latency -clocks [get_clocks clk] -scenes $corner \
    -digits 3]
  # Every sink takes the rising edge, so the rise -> rise block holds them all
  set block [lindex [split [regsub -all {\n\s*\n} $text "\x01"] "\x01"] 0]
  if { ![regexp {rise -> rise} $block] } {
    error "port hold: no rise -> rise latency at $corner:\n$text"
  }
  set early_pin "-"
  set late_pin "-"
  foreach line [split $block "\n"] {
    # The early figure stands in the first column and the late in the second
    if { [regexp {^(\s*)-?[0-9.]+\s+network latency\s+(\S+)} $line -> lead pin] } {
      if { [string length $lead] < 8 } {
        set early_pin $pin
      } else {
        set late_pin $pin
      }
    }
    if { [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> early late] } {
      return [list $early $late $early_pin $late_pin]
    }
  }
  error "port hold: no latency line at $corner:\n$text"
}

# Early clock arrival at a pin at one corner
proc sbr_port_hold_arrival {pin corner} {
  set text [sbr_port_hold_report report_arrival -scene $corner -digits 3 $pin]
  foreach line [split $text "\n"] {
    if { [regexp {^\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $line -> early late] } {
      return $early
    }
  }
  error "port hold: no rising clock arrival at [get_full_name $pin] at $corner:\n$text"
}

# Set the minimum delay of every data input relative to the reference flop's
# clock, the least over the corners of the earliest sink latency less the
# reference latency. Returns one row per corner,
# {corner reference earliest latest earliest_pin latest_pin}, and the delay.
proc sbr_port_hold_apply {} {
  set ref [sbr_port_hold_ref_pin]
  set rows {}
  set delay ""
  foreach corner [sta::scenes] {
    lassign [sbr_port_hold_tree $corner] early late early_pin late_pin
    set reference [sbr_port_hold_arrival $ref $corner]
    lappend rows [list $corner $reference $early $late $early_pin $late_pin]
    set lead [expr {$early - $reference}]
    if { $delay eq "" || $lead < $delay } {
      set delay $lead
    }
  }
  set clk_port [get_ports clk]
  set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
  set_input_delay -clock clk -min -add_delay -reference_pin $ref $delay $data_inputs
  return [list $rows $delay]
}

# Set the delays and print the latency rows and the delay to the step's log
proc sbr_port_hold_log {} {
  lassign [sbr_port_hold_apply] rows delay
  foreach row $rows {
    lassign $row corner reference early late early_pin late_pin
    puts [format "port hold %s: reference %.3f ps, earliest sink %.3f ps (%s), latest sink %.3f ps (%s)" \
      $corner $reference $early $early_pin $late $late_pin]
  }
  puts [format "port hold: minimum input delay %.3f ps from %s" $delay $::env(SBR_HOLD_REF)]
}
