# ============================================================================
# sbr_free_list_heads.sby : head refill proof for the free list
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D SBR_SLOTS=8 -D SBR_GROUPS=16 -D SBR_MAX_CHILDREN=4 -D SBR_MAX_WINDOW=2 -D SBR_STREAM_BITS=512 sbr_pkg.sv sbr_ram_1r1w.sv sbr_free_list.sv sbr_free_list_formal.sv --top sbr_free_list_formal
prep -top sbr_free_list_formal
memory_map
opt -fast

[files]
../rtl/sbr_pkg.sv
../rtl/sbr_ram_1r1w.sv
../rtl/sbr_free_list.sv
sbr_free_list_formal.sv
