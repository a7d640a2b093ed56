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
    .inc_gen          (i1_gen_reg),
    .inc_zero0        (i1_zero0_reg),
    .inc_zero1        (i1_zero1_reg),
    .inc_young        (i1_young),
    .inc_raised       (i1_raised),
    .inc_half0        (i1_half0),
    .inc_half1        (i1_half1),
    .inc_sum          (i1_sum),
    .clear_valid      (clear_valid),
    .clear_slot       (clear_slot),
    .clear_vec        (clear_vec),
    .wipe_vec         (wipe_vec),
    .zero_use         (zero_use),
    .gen              (gen_reg),
    .zero0            (zero0_reg),
    .zero1            (zero1_reg),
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
    .full_map0      (full_map0),
    .full_map1      (full_map1),
    .tree_upd_valid (tree_upd_valid),
    .sent_init      (SENT_INIT),
    .last_valid     (f6_valid_reg),
    .last_slot      (f6_slot_reg),
    .last_entry     (f6_entry_reg),
    .last_sent      (f6_sent_reg),
    .read_valid     (f3_valid_reg),
    .read_half0     (f3_half0),
    .read_half1     (f3_half1),
    .read_pend      (f3_pend)
);
