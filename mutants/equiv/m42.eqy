# ============================================================================
# m42.eqy : same-clock source write of the scan lane against the original
# ============================================================================
# {gold} and {gate} are filled by run.py with the unchanged and the mutated
# copy. The proof is made at SLOT_W 3 with 3-bit counts and limits.

# The sources are read with -defer and the parameters set by hierarchy, so
# only the reduced build is elaborated. A plain read elaborates the default
# build first, which triples the read time of the top-level proof.
[gold]
read_verilog -sv -defer -I{gold}/rtl {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_conn_lane.v {gold}/rtl/stl_conn_store.v {gold}/rtl/stl_conn_cfg.v {gold}/rtl/stl_conn_walk.v {gold}/rtl/stl_conn_maps.v {gold}/rtl/stl_conn_pair.v {gold}/rtl/stl_tick.v {gold}/rtl/stl_conn.v
hierarchy -top stl_conn -chparam SLOT_W 3 -chparam CNT_W 3 -chparam LIM_W 3
prep
memory_map
rename -top stl_conn

[gate]
read_verilog -sv -defer -I{gold}/rtl {gold}/rtl/stl_ram_1r1w.v {gate}/rtl/stl_conn_lane.v {gold}/rtl/stl_conn_store.v {gold}/rtl/stl_conn_cfg.v {gold}/rtl/stl_conn_walk.v {gold}/rtl/stl_conn_maps.v {gold}/rtl/stl_conn_pair.v {gold}/rtl/stl_tick.v {gold}/rtl/stl_conn.v
hierarchy -top stl_conn -chparam SLOT_W 3 -chparam CNT_W 3 -chparam LIM_W 3
prep
memory_map
rename -top stl_conn

# The skip flags of the decrement and scan lanes differ, and so do the source
# write enables that follow from them, so they are left unmatched together
# with the slot and valid pipelines of both lanes. The source map is then
# compared with the lane pipelines inside its partition, where the priority
# of the decrement lane over the scan lane shows the two writes agree.
[match *]
gold-nomatch /g_lane\[[12]\]\.u_lane\.(s[123]_(valid|slot|skip)_reg|source_skip|source_wr_en|done_slot|done_valid|stage_slot|s[123]_row|bank_wr_en|bank_wr_row)/
gold-nomatch /lane_(source_wr_en|done_slot|done_valid|stage_slot|bank_wr_en|bank_wr_row).*/
gold-nomatch /u_maps\.(source_wr_en|source_wr_slot|source_vec).*/

# Registers whose input is a constant are replaced by it, and names left
# without a driver or a load are dropped, so only live logic is compared
[script]
flatten
opt -full
opt_dff -sat
opt_clean -purge

[strategy sat]
use sat
depth 5
