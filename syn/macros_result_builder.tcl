# ============================================================================
# macros_result_builder.tcl : result builder macros in two bands of stacks
# ============================================================================

# The builder holds the row buffers of its pool, each a set of column
# macros, and the replay metadata RAM. Left to the flow's macro placer they
# were set with gaps that left narrow strips of rows, which the power grid
# could not reach (a channel the grid step could not repair, or rows with no
# ground strap). Here the buffer columns stand in stacks, paired back to back
# with their pin edges facing out and a channel of rows after each pair, in a
# band along the bottom and a band along the top of the core. The metadata
# macros form one more pair at the end of the bottom band. Macros within a
# stack or a pair stand two halos apart, which the platform's 2 um row cut
# clears of rows, and every other gap is a full channel.
source [file join [file dirname [info script]] macro_stacks.tcl]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macros per stack, and the width of the row channel after a pair
set per_stack 3
set channel   14.0

# ============================================================================
# Macros by buffer and column, and the metadata RAM
# ============================================================================

set block   [ord::get_db_block]
set dbu     [expr { double([$block getDbUnitsPerMicron]) }]
set columns [dict create]
set meta    [list]
set col_w   0
set col_h   0
set meta_w  0
set meta_h  0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$inst getName]
  set w    [expr { [$master getWidth] / $dbu }]
  set h    [expr { [$master getHeight] / $dbu }]
  if { [regexp {^u_pool\.g_buffer\\?\[([0-9]+)\\?\]\..*g_column\\?\[([0-9]+)\\?\]} \
    $name -> buffer column] } {
    dict set columns [format "%03d %03d" $buffer $column] $name
    set col_w [expr { max($col_w, $w) }]
    set col_h [expr { max($col_h, $h) }]
  } elseif { [string match "u_pick.u_meta_ram.*" $name] } {
    lappend meta $name
    set meta_w [expr { max($meta_w, $w) }]
    set meta_h [expr { max($meta_h, $h) }]
  } else {
    error "macros_result_builder: macro $name is neither a buffer column nor metadata"
  }
}

if { [dict size $columns] == 0 } {
  error "macros_result_builder: no buffer column macros"
}
if { [llength $meta] > 2 } {
  error "macros_result_builder: [llength $meta] metadata macros, the script places up to 2"
}

# Stacks of buffer columns in buffer and column order, bottom first
set stacks [list]
set names  [list]
foreach key [lsort [dict keys $columns]] {
  lappend names [dict get $columns $key]
  if { [llength $names] == $per_stack } {
    lappend stacks $names
    set names [list]
  }
}
if { [llength $names] > 0 } {
  lappend stacks $names
}

# ============================================================================
# Geometry
# ============================================================================

lassign [sbr_core_um] core_lx core_ly core_w core_h

set gap_x   [expr { 2 * $halo_x }]
set gap_y   [expr { 2 * $halo_y }]
set pair_w  [expr { 2 * $col_w + $gap_x }]
set stack_h [expr { $per_stack * $col_h + ($per_stack - 1) * $gap_y }]

# Whole pairs go to the bottom band, which also takes the metadata pair
set count   [llength $stacks]
set pairs   [expr { ($count + 1) / 2 }]
set low     [expr { 2 * (($pairs + 1) / 2) }]
set bottom  [lrange $stacks 0 [expr { $low - 1 }]]
set top     [lrange $stacks $low end]

proc band_width { stacks pair_w channel } {
  set pairs [expr { ([llength $stacks] + 1) / 2 }]
  return [expr { $pairs * ($pair_w + $channel) }]
}

set meta_pair_w [expr { [llength $meta] * $meta_w + ([llength $meta] - 1) * $gap_x }]
set bottom_w    [expr { [band_width $bottom $pair_w $channel] + $meta_pair_w }]
set top_w       [band_width $top $pair_w $channel]

# The bands sit one halo inside the bottom and top core edges, so that no
# rows lie between a macro and those edges, and start one channel from the
# left edge. The rows between the bands form a channel as well.
set x0     [expr { $core_lx + $channel }]
set y_low  [expr { $core_ly + $halo_y }]
set y_high [expr { $core_ly + $core_h - $halo_y - $stack_h }]
set middle [expr { $y_high - $y_low - $stack_h - $gap_y }]

if { $middle < $channel } {
  error [format "macros_result_builder: core %.1f um high leaves %.1f um of rows between two bands of %.1f um" \
    $core_h $middle $stack_h]
}
foreach width [list $bottom_w $top_w] {
  if { $x0 + $width > $core_lx + $core_w } {
    error [format "macros_result_builder: a band of %.1f um does not fit a core %.1f um wide" \
      $width $core_w]
  }
}

utl::info FLW 903 [format "Result builder: %d stacks of up to %d buffer columns in bands of %.1f and %.1f um, %d metadata macros" \
  $count $per_stack $bottom_w $top_w [llength $meta]]

# ============================================================================
# Placement
# ============================================================================

set placed [sbr_place_stacks $bottom $x0 $y_low $col_w $col_h $gap_x $gap_y $channel]
incr placed [sbr_place_stacks $top $x0 $y_high $col_w $col_h $gap_x $gap_y $channel]

# The metadata macros follow the last channel of the bottom band, back to back
set meta_x [expr { $x0 + [band_width $bottom $pair_w $channel] }]
set meta_stacks [list]
foreach name $meta {
  lappend meta_stacks [list $name]
}
incr placed [sbr_place_stacks $meta_stacks $meta_x $y_low $meta_w $meta_h $gap_x $gap_y $channel]

if { $placed != [dict size $columns] + [llength $meta] } {
  error "macros_result_builder: placed $placed macros"
}
