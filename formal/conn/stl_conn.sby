# ============================================================================
# stl_conn.sby : live count store proof at 4 slots
# ============================================================================

# The harness runs the unit with 3-bit counts and limits, watches one slot
# chosen in reset, and checks the count of every lane operation on it, every
# window read of it, and its stage and full bits at every edge. Depth 20
# spans reset, the 2-row sweep, four clocks of settling and twelve clocks of
# updates on the three ports, configuration words and window reads, so the
# watched slot can take updates on several ports in one clock and in each of
# the four clocks before them, and the last of them is checked after its
# four-clock pipeline. The ramp task adds dirty words, so ramps start at a
# commit and the walker steps them, at a depth of 16. The cover task shows
# three ports and nearby clocks on one slot, and a ramp that the walker
# steps and ends.
[tasks]
bmc
ramp
cover

[options]
bmc: mode bmc
bmc: depth 20
ramp: mode bmc
ramp: depth 16
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
ramp: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL -I . stl_defs.vh stl_ram_1r1w.v stl_conn_lane.v stl_conn_pair.v stl_conn_store.v stl_conn_cfg.v stl_conn_walk.v stl_conn_maps.v stl_tick.v stl_conn.v stl_conn_formal.sv --top stl_conn_formal
~bmc: read_slang -D FORMAL -D STL_CONN_RAMP -I . stl_defs.vh stl_ram_1r1w.v stl_conn_lane.v stl_conn_pair.v stl_conn_store.v stl_conn_cfg.v stl_conn_walk.v stl_conn_maps.v stl_tick.v stl_conn.v stl_conn_formal.sv --top stl_conn_formal
prep -top stl_conn_formal
memory_map
opt -fast

[files]
../../rtl/stl_defs.vh
../../rtl/stl_ram_1r1w.v
../../rtl/stl_conn_lane.v
../../rtl/stl_conn_pair.v
../../rtl/stl_conn_store.v
../../rtl/stl_conn_cfg.v
../../rtl/stl_conn_walk.v
../../rtl/stl_conn_maps.v
../../rtl/stl_tick.v
../../rtl/stl_conn.v
stl_conn_formal.sv
