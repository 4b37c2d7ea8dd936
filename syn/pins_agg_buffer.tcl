# ============================================================================
# pins_agg_buffer.tcl : aggregation buffer clock pin at mid edge
# ============================================================================

# The buffer's clock tree is rooted near the die centre. Left to the
# pin placer, clk lands near a corner and the wire to the root adds about
# 200 ps to every sink's latency, which the port hold budget does not cover.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set mid   [expr { ([$die yMin] + [$die yMax]) / 2.0 / $dbu }]

set_io_pin_constraint -pin_names {clk} -region left:[expr { $mid - 10 }]-[expr { $mid + 10 }]
