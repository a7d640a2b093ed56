# ============================================================================
# stl_hazard.sby : flow table ordering proof at 16 buckets and 4 slots
# ============================================================================

# A window task runs three operations, the third HAZARD_GAP clocks after the
# second, and its depth lets the check of the third decision run. A clocked
# check samples the step before the one it is reported in, so every depth is
# one more than the last decision step. Gaps 4 to 16 span the rest of
# the window from the RAM read at L2 to the write at L17, which the bmc task
# covers up to a gap of 3. The window cover shows a hit at a gap of 13.
# A flowlet task starts the second operation twelve clocks after the first,
# so it can keep the first's entry in a flowlet pool without a selection, and
# the third, at a gap of 1 or 11, can then meet a boundary that only the
# second's rewrite shows.
[tasks]
bmc dense
cover dense
window04 window
window05 window
window06 window
window07 window
window08 window
window09 window
window10 window
window11 window
window12 window
window13 window
window14 window
window15 window
window16 window
window_cover
flowlet01 window
flowlet11 window

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 33
window: mode bmc
window04: depth 30
window05: depth 31
window06: depth 32
window07: depth 33
window08: depth 34
window09: depth 35
window10: depth 36
window11: depth 37
window12: depth 38
window13: depth 39
window14: depth 40
window15: depth 41
window16: depth 42
flowlet01: depth 38
flowlet11: depth 48
window_cover: mode cover
window_cover: depth 39

[engines]
bmc: smtbmc bitwuzla
window: smtbmc bitwuzla
cover: smtbmc yices
window_cover: smtbmc yices

[script]
dense: read_slang -D FORMAL -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window_cover: read_slang -D FORMAL -D HAZARD_GAP=13 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window04: read_slang -D FORMAL -D HAZARD_GAP=4 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window05: read_slang -D FORMAL -D HAZARD_GAP=5 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window06: read_slang -D FORMAL -D HAZARD_GAP=6 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window07: read_slang -D FORMAL -D HAZARD_GAP=7 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window08: read_slang -D FORMAL -D HAZARD_GAP=8 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window09: read_slang -D FORMAL -D HAZARD_GAP=9 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window10: read_slang -D FORMAL -D HAZARD_GAP=10 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window11: read_slang -D FORMAL -D HAZARD_GAP=11 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window12: read_slang -D FORMAL -D HAZARD_GAP=12 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window13: read_slang -D FORMAL -D HAZARD_GAP=13 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window14: read_slang -D FORMAL -D HAZARD_GAP=14 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window15: read_slang -D FORMAL -D HAZARD_GAP=15 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
window16: read_slang -D FORMAL -D HAZARD_GAP=16 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
flowlet01: read_slang -D FORMAL -D HAZARD_LEAD=12 -D HAZARD_GAP=1 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
flowlet11: read_slang -D FORMAL -D HAZARD_LEAD=12 -D HAZARD_GAP=11 -I . stl_defs.vh stl_ram_1r1w.v stl_secded_enc.v stl_secded_dec.v stl_ftab_merge.v stl_ftab_store.v stl_ftab.v stl_sel_view.v stl_sel_place.v stl_sel_conn.v stl_sel.v stl_hazard_ref.sv stl_hazard_formal.sv --top stl_hazard_formal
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
../../rtl/stl_sel.v
../../dv/checkers/stl_hazard_ref.sv
stl_hazard_formal.sv
