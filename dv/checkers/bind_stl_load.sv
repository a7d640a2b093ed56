// ============================================================================
// bind_stl_load.sv : binds the load checkers into the load unit
// ============================================================================

bind stl_load stl_load_chk #(
    .SLOT_W      (SLOT_W),
    .POOL_W      (POOL_W),
    .CLEAR_DELAY (CLEAR_DELAY)
) u_load_chk (
    .clk              (clk),
    .rst              (rst),
    .load_init_done   (load_init_done),
    .up_map0          (up_map0),
    .up_map1          (up_map1),
    .keep_map0        (keep_map0),
    .keep_map1        (keep_map1),
    .pend_inc_valid   (pend_inc_valid),
    .pend_inc_slot    (pend_inc_slot),
    .inc_valid        (i1_valid_reg),
    .inc_zero         (i1_zero_reg),
    .inc_next         (i1_pend_next),
    .clear_valid      (clear_valid),
    .clear_slot       (clear_slot),
    .tel_wr_valid     (tel_wr_valid),
    .tel_wr_ready     (tel_wr_ready),
    .tel_wr_kind      (tel_wr_kind),
    .tel_wr_slot      (tel_wr_slot),
    .tel_wr_load_en   (tel_wr_load_en),
    .tel_wr_load      (tel_wr_load),
    .tree_upd_valid   (tree_upd_valid),
    .tree_upd_pool    (tree_upd_pool),
    .tree_upd_root_en (tree_upd_root_en),
    .tree_upd_level   (tree_upd_level),
    .tree_upd_value   (tree_upd_value)
);

bind stl_load_feeder stl_load_feeder_chk #(
    .SLOT_W (SLOT_W),
    .MARKS  (MARKS),
    .SENT_W (SENT_W)
) u_feeder_chk (
    .clk            (clk),
    .rst            (rst),
    .init_active    (init_active),
    .dirty          (dirty_reg),
    .pick_valid     (pick_valid),
    .pick_slot      (pick_slot),
    .mark_valid     (mark_valid),
    .tree_upd_valid (tree_upd_valid),
    .sent_init      (SENT_INIT),
    .last_valid     (f6_valid_reg),
    .last_slot      (f6_slot_reg),
    .last_entry     (f6_entry_reg),
    .last_sent      (f6_sent_reg)
);
