# ============================================================================
# m19.eqy : weight tie-off of the feeder against the original
# ============================================================================
# {gold} and {gate} are filled by run.py with the unchanged and the mutated
# copy. The proof is made at SLOT_W 4 and POOL_W 2.

# The sources are read with -defer and the parameters set by hierarchy, so
# only the reduced build is elaborated. A plain read elaborates the default
# build first, which triples the read time of the top-level proof.
[gold]
read_verilog -sv -defer -I{gold}/rtl {gold}/rtl/stl_load_feeder.v {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_recip.v
hierarchy -top stl_load_feeder -chparam HAS_WEIGHT 0 -chparam SLOT_W 4 -chparam POOL_W 2 -chparam INIT_W 4
prep

[gate]
read_verilog -sv -defer -I{gold}/rtl {gate}/rtl/stl_load_feeder.v {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_recip.v
hierarchy -top stl_load_feeder -chparam HAS_WEIGHT 0 -chparam SLOT_W 4 -chparam POOL_W 2 -chparam INIT_W 4
prep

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
