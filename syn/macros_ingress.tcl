# ============================================================================
# macros_ingress.tcl : ingress payload RAM macros in one block at the centre
# ============================================================================

# The payload RAM is one bank of column macros. Left to the flow's macro
# placer they ring the die edge, and the clock tree that reaches them spans the
# whole die, so their clock arrives after that of the write register that
# drives their write data, by more than hold repair can make up. Here they
# sit in stacks of four at the centre of the core, near the root of the tree.
source [file join [file dirname [info script]] macro_stacks.tcl]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macros per stack, and the width of the row channel in front of a pin edge
set per_stack 4
set channel   14.0

set columns [dict create]
lassign [sbr_block_macros] macro_names width height

foreach name $macro_names {
  if { ![regexp {g_column\\?\[([0-9]+)\\?\]} $name -> column] } {
    error "macros_ingress: no column in $name"
  }
  if { [dict exists $columns $column] } {
    error "macros_ingress: two macros for column $column"
  }
  dict set columns $column $name
}

set count [dict size $columns]
if { $count == 0 } {
  error "macros_ingress: no macros"
}

# Stacks are paired back to back with their pin edges facing out, and a
# channel of rows lies between two pairs
set stacks  [expr { ($count + $per_stack - 1) / $per_stack }]
set pairs   [expr { ($stacks + 1) / 2 }]
set pair_w  [expr { 2 * $width + 2 * $halo_x }]
set block_w [expr { $pairs * $pair_w + ($pairs - 1) * $channel }]
set block_h [expr { $per_stack * $height + ($per_stack - 1) * 2 * $halo_y }]

lassign [sbr_core_um] core_lx core_ly core_w core_h

set margin_x [expr { ($core_w - $block_w) / 2 }]
set margin_y [expr { ($core_h - $block_h) / 2 }]
if { $margin_x < $channel || $margin_y < $channel } {
  error [format "macros_ingress: core %.1f x %.1f um too small for a %.1f x %.1f um block" \
    $core_w $core_h $block_w $block_h]
}

utl::info FLW 902 [format "Ingress payload RAM: %d stacks of %d macros in %.1f x %.1f um" \
  $stacks $per_stack $block_w $block_h]

# ============================================================================
# Placement
# ============================================================================

set stack_list [list]
for { set stack 0 } { $stack < $stacks } { incr stack } {
  set names [list]
  for { set column [expr { $stack * $per_stack }] } \
    { $column < min($count, ($stack + 1) * $per_stack) } { incr column } {
    if { ![dict exists $columns $column] } {
      error "macros_ingress: no macro for column $column"
    }
    lappend names [dict get $columns $column]
  }
  lappend stack_list $names
}

sbr_place_stacks $stack_list [expr { $core_lx + $margin_x }] [expr { $core_ly + $margin_y }] \
  $width $height [expr { 2 * $halo_x }] [expr { 2 * $halo_y }] $channel
