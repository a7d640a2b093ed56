// ============================================================================
// bind_stl_sel.sv : binds the selector checker into every selector
// ============================================================================

bind stl_sel stl_sel_chk #(
    .HAS_FTAB (HAS_FTAB),
    .SLOT_W   (SLOT_W),
    .POOL_W   (POOL_W)
) u_sel_chk (
    .clk            (clk),
    .rst            (rst),
    .in_valid       (in_valid),
    .in_ctx         (in_ctx),
    .in_need_sel    (in_need_sel),
    .in_sel_status  (in_sel_status),
    .in_sel_slot    (in_sel_slot),
    .keep_map0      (keep_map0),
    .keep_map1      (keep_map1),
    .wb_new         (wb_new),
    .wb_new_flow    (wb_new_flow),
    .flowlet_boundary (rule_hit && flowlet_mode && hit_mark && !fin && !reset_bit && boundary),
    .dec_valid      (dec_valid),
    .dec_data       (dec_data),
    .ev_valid       (ev_valid),
    .ev_data        (ev_data),
    .pend_inc_valid (pend_inc_valid),
    .pend_inc_slot  (pend_inc_slot),
    .conn_inc_valid (conn_inc_valid),
    .conn_inc_slot  (conn_inc_slot),
    .conn_dec_valid (conn_dec_valid),
    .conn_dec_slot  (conn_dec_slot),
    .conn_scan_valid (conn_scan_valid),
    .conn_scan_slot (conn_scan_slot),
    .hit_member     (hit_member[SLOT_W-1:0]),
    .scan_delete    (scan_delete),
    .loc_member     (loc_member),
    .cnt_valid      (cnt_valid),
    .cnt_pool       (cnt_pool),
    .cnt_slot       (cnt_slot),
    .cnt_flags      (cnt_flags),
    .gcnt_inserted  (gcnt_inserted),
    .gcnt_scan      (gcnt_scan)
);
