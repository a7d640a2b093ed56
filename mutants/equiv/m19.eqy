# ============================================================================
# m19.eqy : weight tie-off of the feeder against the original
# ============================================================================
# {gold} and {gate} are filled by run.py with the unchanged and the mutated
# copy. The proof is made at SLOT_W 4 and POOL_W 2.

[gold]
read_verilog -sv -I{gold}/rtl {gold}/rtl/stl_load_feeder.v {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_recip.v
chparam -set HAS_WEIGHT 0 -set SLOT_W 4 -set POOL_W 2 -set INIT_W 4 stl_load_feeder
prep -top stl_load_feeder

[gate]
read_verilog -sv -I{gold}/rtl {gate}/rtl/stl_load_feeder.v {gold}/rtl/stl_ram_1r1w.v {gold}/rtl/stl_recip.v
chparam -set HAS_WEIGHT 0 -set SLOT_W 4 -set POOL_W 2 -set INIT_W 4 stl_load_feeder
prep -top stl_load_feeder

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
