# ============================================================================
# macros_agg_buffer.tcl : aggregation buffer macro columns
# ============================================================================

source [file join [file dirname [info script]] macro_stacks.tcl]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# ============================================================================
# Macros by bank, depth and column
# ============================================================================

# A bank deeper than its macro is split by the RAM wrapper into macro rows,
# which stack above each other in their bank's place
set found   [dict create]
set banks   0
set depth   0
set columns 0
lassign [sbr_block_macros] macro_names width height

foreach name $macro_names {
  if { ![regexp {^g_bank\\?\[([0-9]+)\\?\]\..*g_bank\\?\[([0-9]+)\\?\]\..*g_column\\?\[([0-9]+)\\?\]} \
    $name -> bank row column] } {
    error "macros_agg_buffer: no bank, macro row and column in $name"
  }
  dict set found $name [list $bank $row $column]
  set banks   [expr { max($banks, $bank + 1) }]
  set depth   [expr { max($depth, $row + 1) }]
  set columns [expr { max($columns, $column + 1) }]
}

set macros [dict create]
dict for {name place} $found {
  lassign $place bank row column
  dict set macros $column [expr { $bank * $depth + $row }] $name
}
set banks [expr { $banks * $depth }]

if { $columns == 0 } {
  error "macros_agg_buffer: no macros"
}

# ============================================================================
# Stacks and channels
# ============================================================================

# Two columns of every bank share one stack, so the bank read mux of a lane
# sits next to its own macros. Stacks are paired back to back with the pins
# facing out, and every pin edge faces a channel of standard-cell rows. The
# gaps inside a pair and between macros of a stack hold no rows.
set per_stack [expr { 2 * $banks }]
set stacks    [expr { ($columns + 1) / 2 }]
set groups    [expr { ($stacks + 1) / 2 }]
set gap_x     [expr { 2 * $halo_x }]
set gap_y     [expr { 2 * $halo_y }]

lassign [sbr_core_um] core_lx core_ly core_w core_h

set stack_h   [expr { $per_stack * $height + ($per_stack - 1) * $gap_y }]
set macro_w   [expr { $stacks * $width + ($stacks / 2) * $gap_x }]
set channel_w [expr { ($core_w - $macro_w) / ($groups + 1) }]
set margin_y  [expr { ($core_h - $stack_h) / 2 }]

# A channel must keep rows between the row halos of its two pin edges
if { $channel_w < 4 * $halo_x + 4 || $margin_y < $halo_y + 4 } {
  error [format "macros_agg_buffer: core %.1f x %.1f um too small (channel %.1f um, margin %.1f um)" \
    $core_w $core_h $channel_w $margin_y]
}

utl::info FLW 901 [format "Aggregation buffer: %d stacks of %d macros, channels %.2f um, margins %.2f um" \
  $stacks $per_stack $channel_w $margin_y]

# ============================================================================
# Placement
# ============================================================================

# Each stack holds two adjacent columns, bank by bank
set stack_list [list]
for { set stack 0 } { $stack < $stacks } { incr stack } {
  set names [list]
  for { set part 0 } { $part < 2 } { incr part } {
    set column [expr { 2 * $stack + $part }]
    if { $column >= $columns } {
      break
    }
    for { set bank 0 } { $bank < $banks } { incr bank } {
      if { ![dict exists $macros $column $bank] } {
        error "macros_agg_buffer: no macro for column $column bank $bank"
      }
      lappend names [dict get $macros $column $bank]
    }
  }
  lappend stack_list $names
}

set placed [sbr_place_stacks $stack_list [expr { $core_lx + $channel_w }] \
  [expr { $core_ly + $margin_y }] $width $height $gap_x $gap_y $channel_w]

# ============================================================================
# Check
# ============================================================================

# Two macros with one bank and column would leave one of them to the placer
if { $placed != [llength $macro_names] } {
  error "macros_agg_buffer: $placed of [llength $macro_names] macros placed"
}
