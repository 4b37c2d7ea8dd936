# ============================================================================
# sbr_alloc_ownership.sby : slot ownership proof for stage A
# ============================================================================

[tasks]
prove_normal
bmc
cover

[options]
prove_normal: mode prove
prove_normal: depth 3
bmc: mode bmc
bmc: depth 39
cover: mode cover
cover: depth 56
timeout 900

[engines]
prove_normal: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
prove_normal: read_slang -D SBR_FORMAL_NORMAL -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 sbr_pkg.sv sbr_ram_1p.sv sbr_ram_1r1w.sv sbr_fifo_1r1w.sv sbr_free_list.sv sbr_park_dir.sv sbr_group_table.sv sbr_alloc_lookup.sv sbr_alloc_decide.sv sbr_alloc_pool.sv sbr_slot_alloc.sv sbr_alloc_formal.sv --top sbr_alloc_formal
~prove_normal: read_slang -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 sbr_pkg.sv sbr_ram_1p.sv sbr_ram_1r1w.sv sbr_fifo_1r1w.sv sbr_free_list.sv sbr_park_dir.sv sbr_group_table.sv sbr_alloc_lookup.sv sbr_alloc_decide.sv sbr_alloc_pool.sv sbr_slot_alloc.sv sbr_alloc_formal.sv --top sbr_alloc_formal
prep -top sbr_alloc_formal
memory_map
opt -fast

[files]
../rtl/sbr_pkg.sv
../rtl/sbr_ram_1p.sv
../rtl/sbr_ram_1r1w.sv
../rtl/sbr_fifo_1r1w.sv
../rtl/sbr_free_list.sv
../rtl/sbr_park_dir.sv
../rtl/sbr_group_table.sv
../rtl/sbr_alloc_lookup.sv
../rtl/sbr_alloc_decide.sv
../rtl/sbr_alloc_pool.sv
../rtl/sbr_slot_alloc.sv
sbr_alloc_formal.sv
