# ============================================================================
# m45.eqy : injected syndrome of a build without SECDED against the original
# ============================================================================
# {gold} and {gate} are filled by run.py with the unchanged and the mutated
# copy. The proof is made on the top level at HAS_ECC 0, SLOT_W 6, POOL_W 3
# and BKT_W 5.

# The syndrome reaches only the selector, so every other unit and the RAM
# wrapper are read as black boxes, whose inputs are still compared
[gold]
read_verilog -sv -I{gold}/rtl {gold}/rtl/stl_top.v {gold}/rtl/stl_ftab.v {gold}/rtl/stl_ftab_merge.v {gold}/rtl/stl_ftab_store.v {gold}/rtl/stl_secded_enc.v {gold}/rtl/stl_secded_dec.v {gold}/rtl/stl_sel.v {gold}/rtl/stl_sel_view.v {gold}/rtl/stl_sel_conn.v {gold}/rtl/stl_sel_place.v
read_verilog -sv -lib -I{gold}/rtl {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_csr.v {gold}/rtl/stl_ingress.v {gold}/rtl/stl_age.v {gold}/rtl/stl_p2c.v {gold}/rtl/stl_tel.v {gold}/rtl/stl_load.v {gold}/rtl/stl_conn.v {gold}/rtl/stl_ttree.v {gold}/rtl/stl_out.v
chparam -set HAS_ECC 0 -set SLOT_W 6 -set POOL_W 3 -set BKT_W 5 stl_top
prep -top stl_top
memory_map
rename -top stl_top

[gate]
read_verilog -sv -I{gold}/rtl {gold}/rtl/stl_top.v {gold}/rtl/stl_ftab.v {gold}/rtl/stl_ftab_merge.v {gate}/rtl/stl_ftab_store.v {gold}/rtl/stl_secded_enc.v {gold}/rtl/stl_secded_dec.v {gold}/rtl/stl_sel.v {gold}/rtl/stl_sel_view.v {gold}/rtl/stl_sel_conn.v {gold}/rtl/stl_sel_place.v
read_verilog -sv -lib -I{gold}/rtl {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_csr.v {gold}/rtl/stl_ingress.v {gold}/rtl/stl_age.v {gold}/rtl/stl_p2c.v {gold}/rtl/stl_tel.v {gold}/rtl/stl_load.v {gold}/rtl/stl_conn.v {gold}/rtl/stl_ttree.v {gold}/rtl/stl_out.v
chparam -set HAS_ECC 0 -set SLOT_W 6 -set POOL_W 3 -set BKT_W 5 stl_top
prep -top stl_top
memory_map
rename -top stl_top

# Registers whose input is a constant are replaced by it, and names left
# without a driver or a load are dropped, so only live logic is compared
[script]
flatten
opt -full
opt_dff -sat
opt_clean -purge

# Induction runs out of time on the partitions of the hit entry, member and
# ages, which PDR closes within seconds
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
