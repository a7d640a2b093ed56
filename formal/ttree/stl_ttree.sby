# ============================================================================
# stl_ttree.sby : tree proof at 8 slots and 2 pools
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
# Depth 22 spans reset, the 8-clock sweep, five clocks of updates (back to
# back or not) and the 8-clock pipeline that settles the last of them.
bmc: depth 22
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . stl_defs.vh stl_ram_read_first.v stl_ttree.v stl_ttree_formal.sv --top stl_ttree_formal
prep -top stl_ttree_formal
memory_map
opt -fast

[files]
../../rtl/stl_defs.vh
../../rtl/stl_ttree.v
stl_ram_read_first.v
stl_ttree_formal.sv
