# ============================================================================
# sbr_tracker_completion.sby : completion proof for the tracker
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 26
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 sbr_pkg.sv sbr_ram_1p.sv sbr_ram_1r1w.sv sbr_replay_pick.sv sbr_tracker_output.sv sbr_tracker.sv sbr_tracker_formal.sv --top sbr_tracker_formal
prep -top sbr_tracker_formal
memory_map
opt -fast

[files]
../rtl/sbr_pkg.sv
../rtl/sbr_ram_1p.sv
../rtl/sbr_ram_1r1w.sv
../rtl/sbr_replay_pick.sv
../rtl/sbr_tracker_output.sv
../rtl/sbr_tracker.sv
sbr_tracker_formal.sv
