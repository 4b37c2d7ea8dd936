# ============================================================================
# sbr_reliability_events.sby : no drop event without a request
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 12
timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 sbr_pkg.sv sbr_ram_1p.sv sbr_ram_1r1w.sv sbr_fifo.sv sbr_copy_queue.sv sbr_notify_queue.sv sbr_reliability.sv sbr_reliability_events.sv --top sbr_reliability_events
proc
setundef -anyseq
prep -top sbr_reliability_events
memory_map
opt -fast

[files]
../../../rtl/sbr_pkg.sv
../../../rtl/sbr_ram_1p.sv
../../../rtl/sbr_ram_1r1w.sv
../../../rtl/sbr_fifo.sv
../../../rtl/sbr_copy_queue.sv
../../../rtl/sbr_notify_queue.sv
../../../rtl/sbr_reliability.sv
sbr_reliability_events.sv
