# ============================================================================
# sbr_tracker_completion.sby : completion proof for the tracker
# ============================================================================

[tasks]
prove proving
cover covering
prove_cycle proving cycle
cover_cycle covering cycle

[options]
proving: mode prove
proving: depth 3
covering: mode cover
covering: depth 26
timeout 900

[engines]
proving: smtbmc bitwuzla
covering: smtbmc yices

[script]
~cycle: read_slang -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 sbr_pkg.sv sbr_ram_1p.sv sbr_ram_1r1w.sv sbr_fifo.sv sbr_replay_pick.sv sbr_tracker_output.sv sbr_tracker.sv sbr_tracker_formal.sv --top sbr_tracker_formal
cycle: read_slang -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 -G ISSUE_GAP=1 sbr_pkg.sv sbr_ram_1p.sv sbr_ram_1r1w.sv sbr_fifo.sv sbr_replay_pick.sv sbr_tracker_output.sv sbr_tracker.sv sbr_tracker_formal.sv --top sbr_tracker_formal
prep -top sbr_tracker_formal
memory_map
opt -fast

[files]
../rtl/sbr_pkg.sv
../rtl/sbr_ram_1p.sv
../rtl/sbr_ram_1r1w.sv
../rtl/sbr_fifo.sv
../rtl/sbr_replay_pick.sv
../rtl/sbr_tracker_output.sv
../rtl/sbr_tracker.sv
sbr_tracker_formal.sv
