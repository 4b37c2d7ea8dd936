# ============================================================================
# macro_stacks.tcl : macro list, core geometry and macro stacks for the
# macro placement scripts
# ============================================================================

# Core area in microns: lower left x, lower left y, width and height
proc sbr_core_um {} {
  set block [ord::get_db_block]
  set dbu   [expr { double([$block getDbUnitsPerMicron]) }]
  set core  [$block getCoreArea]
  return [list [expr { [$core xMin] / $dbu }] [expr { [$core yMin] / $dbu }] \
    [expr { [$core dx] / $dbu }] [expr { [$core dy] / $dbu }]]
}

# Macro instances of the block: their names, and the largest macro width and
# height in microns
proc sbr_block_macros {} {
  set block  [ord::get_db_block]
  set dbu    [expr { double([$block getDbUnitsPerMicron]) }]
  set names  [list]
  set width  0
  set height 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      lappend names [$inst getName]
      set width  [expr { max($width, [$master getWidth] / $dbu) }]
      set height [expr { max($height, [$master getHeight] / $dbu) }]
    }
  }
  return [list $names $width $height]
}

# Places stacks of macros from x to the right, each from y upwards. A stack is
# a list of instance names, bottom first. Stacks are paired back to back: the
# first of a pair keeps its pin edge on the left, the second is mirrored, and a
# channel of rows follows each pair. Returns the number of macros placed.
proc sbr_place_stacks { stacks x y width height gap_x gap_y channel } {
  set placed 0
  set right  0
  foreach names $stacks {
    set orient  [expr { $right ? "MY" : "R0" }]
    set stack_y $y
    foreach name $names {
      place_macro -macro_name $name -location [list $x $stack_y] -orientation $orient
      incr placed
      set stack_y [expr { $stack_y + $height + $gap_y }]
    }
    set x     [expr { $x + $width + ($right ? $channel : $gap_x) }]
    set right [expr { !$right }]
  }
  return $placed
}
