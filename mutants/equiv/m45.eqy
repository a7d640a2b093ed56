# ============================================================================
# m45.eqy : injected syndrome of a build without SECDED against the original
# ============================================================================
# {gold} and {gate} are filled by run.py with the unchanged and the mutated
# copy. The proof is made on the top level at HAS_ECC 0, SLOT_W 6, POOL_W 3
# and BKT_W 5.

# The sources are read with -defer and the parameters set by hierarchy, so
# only the reduced build is elaborated. A plain read elaborates the default
# build first, which triples the read time of the top-level proof.

# The syndrome reaches only the selector, so every other unit and the RAM
# wrapper are read as black boxes, whose inputs are still compared
[gold]
read_verilog -sv -defer -I{gold}/rtl {gold}/rtl/stl_top.v {gold}/rtl/stl_ftab.v {gold}/rtl/stl_ftab_merge.v {gold}/rtl/stl_ftab_store.v {gold}/rtl/stl_secded_enc.v {gold}/rtl/stl_secded_dec.v {gold}/rtl/stl_sel.v {gold}/rtl/stl_sel_view.v {gold}/rtl/stl_sel_conn.v {gold}/rtl/stl_sel_place.v {gold}/rtl/stl_sel_chg.v
read_verilog -sv -lib -I{gold}/rtl {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_csr.v {gold}/rtl/stl_ingress.v {gold}/rtl/stl_age.v {gold}/rtl/stl_p2c.v {gold}/rtl/stl_tel.v {gold}/rtl/stl_load.v {gold}/rtl/stl_conn.v {gold}/rtl/stl_ttree.v {gold}/rtl/stl_out.v {gold}/rtl/stl_sync.v
hierarchy -top stl_top -chparam HAS_ECC 0 -chparam SLOT_W 6 -chparam POOL_W 3 -chparam BKT_W 5
prep
memory_map
rename -top stl_top

[gate]
read_verilog -sv -defer -I{gold}/rtl {gold}/rtl/stl_top.v {gold}/rtl/stl_ftab.v {gold}/rtl/stl_ftab_merge.v {gate}/rtl/stl_ftab_store.v {gold}/rtl/stl_secded_enc.v {gold}/rtl/stl_secded_dec.v {gold}/rtl/stl_sel.v {gold}/rtl/stl_sel_view.v {gold}/rtl/stl_sel_conn.v {gold}/rtl/stl_sel_place.v {gold}/rtl/stl_sel_chg.v
read_verilog -sv -lib -I{gold}/rtl {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_csr.v {gold}/rtl/stl_ingress.v {gold}/rtl/stl_age.v {gold}/rtl/stl_p2c.v {gold}/rtl/stl_tel.v {gold}/rtl/stl_load.v {gold}/rtl/stl_conn.v {gold}/rtl/stl_ttree.v {gold}/rtl/stl_out.v {gold}/rtl/stl_sync.v
hierarchy -top stl_top -chparam HAS_ECC 0 -chparam SLOT_W 6 -chparam POOL_W 3 -chparam BKT_W 5
prep
memory_map
rename -top stl_top

# The input word of the sixth merge stage splits into a partition a bit, so
# its bits are merged into one, which induction proves in seconds
[partition *]
merge /g_ftab\.u_ftab\.g_merge\[6\]\.in_data/ /g_ftab\.u_ftab\.g_merge\[6\]\.in_data/

# Registers whose input is a constant are replaced by it, and names left
# without a driver or a load are dropped, so only live logic is compared
[script]
flatten
opt -full
opt_dff -sat
opt_clean -purge

# Induction runs out of time on the partitions of the hit entry, member and
# ages, which PDR closes within seconds, so those go to PDR directly
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
pin stl_top.g_ftab.u_ftab.early_coarse_age
pin stl_top.g_ftab.u_ftab.early_flowlet_age
pin stl_top.g_ftab.u_ftab.early_member
pin stl_top.u_sel.hit_age
pin stl_top.u_sel.hit_entry
pin stl_top.u_sel.hit_flowlet_age
engine abc pdr
xprop off
timeout 300
