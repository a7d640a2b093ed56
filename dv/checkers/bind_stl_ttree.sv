// ============================================================================
// bind_stl_ttree.sv : binds the tree checker into every tree
// ============================================================================

bind stl_ttree stl_ttree_chk #(
    .SLOT_W (SLOT_W),
    .POOL_W (POOL_W)
) u_ttree_chk (
    .clk             (clk),
    .rst             (rst),
    .ttree_init_done (ttree_init_done),
    .upd_valid       (upd_valid),
    .upd_slot        (upd_slot),
    .upd_pool        (upd_pool),
    .upd_root_en     (upd_root_en),
    .upd_level       (upd_level),
    .upd_value       (upd_value),
    .root_wr_en      (root_wr_en),
    .root_wr_pool    (root_wr_pool),
    .root_wr_node    (root_wr_node)
);
