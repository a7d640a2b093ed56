# ============================================================================
# stl_sync.sby : sync record queue proof at 4 records a lane
# ============================================================================

# The first operation is offered in step 2 and the first drop can reach
# the state machine in step 10, so depth 16 leaves five steps of sends,
# skips and markers after it. Each further step about triples the solver
# time.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -D FORMAL -I . stl_defs.vh stl_sync_size.vh stl_ram_1r1w.v stl_fifo.v stl_sync_crc.v stl_sync_rx.v stl_sync_proto.v stl_sync_queue.v stl_sync_emit.v stl_sync.v stl_sync_formal.sv --top stl_sync_formal
prep -top stl_sync_formal
memory_map
opt -fast

[files]
../../rtl/stl_defs.vh
../../rtl/stl_ram_1r1w.v
../../rtl/stl_fifo.v
../../rtl/stl_sync_crc.v
../../rtl/stl_sync_rx.v
../../rtl/stl_sync_proto.v
../../rtl/stl_sync_queue.v
../../rtl/stl_sync_emit.v
../../rtl/stl_sync.v
stl_sync_size.vh
stl_sync_formal.sv
