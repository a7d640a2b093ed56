# ============================================================================
# stl_hazard.sby : flow table ordering proof at 16 buckets and 4 slots
# ============================================================================

# The window and flowlet tasks run three operations, the third a gap after
# the second, and their depth lets the check of the third decision run for
# the largest gap. A clocked check samples the step before the one it is
# reported in, so every depth is one more than the last decision step. The
# window task takes every gap from 4 to 16 in one run, with the gap chosen in
# reset, and so spans the rest of the window from the RAM read at L2 to the
# write at L17, which the bmc task covers up to a gap of 3. The window cover
# shows a hit at a gap of 13. A flowlet task starts the second operation
# twelve clocks after the first, so it can keep the first's entry in a
# flowlet pool without a selection, and the third, at a gap of 1 or 11, can
# then meet a boundary that only the second's rewrite shows.
[tasks]
bmc dense
cover dense
window three
window_cover
flowlet01 three
flowlet11 three

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 33
three: mode bmc
window: depth 42
flowlet01: depth 38
flowlet11: depth 48
window_cover: mode cover
window_cover: depth 39

[engines]
bmc: smtbmc bitwuzla
three: smtbmc bitwuzla
cover: smtbmc yices
window_cover: smtbmc yices

[script]
dense: read_slang -D FORMAL -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel_chg.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window_cover: read_slang -D FORMAL -D HAZARD_GAP=13 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel_chg.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window: read_slang -D FORMAL -D HAZARD_GAP=4 -D HAZARD_GAP_MAX=16 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel_chg.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
flowlet01: read_slang -D FORMAL -D HAZARD_LEAD=12 -D HAZARD_GAP=1 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel_chg.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
flowlet11: read_slang -D FORMAL -D HAZARD_LEAD=12 -D HAZARD_GAP=11 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel_chg.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
prep -top stl_hazard_formal
memory_map
opt -fast

[files]
../../rtl/stl_defs.vh
../../rtl/stl_ram_1r1w.v
../../rtl/stl_secded_enc.v
../../rtl/stl_secded_dec.v
../../rtl/stl_ftab_merge.v
../../rtl/stl_ftab_store.v
../../rtl/stl_ftab.v
../../rtl/stl_sel_view.v
../../rtl/stl_sel_place.v
../../rtl/stl_sel_conn.v
../../rtl/stl_sel_chg.v
../../rtl/stl_sel.v
../../dv/checkers/stl_hazard_ref.sv
stl_hazard_formal.sv
