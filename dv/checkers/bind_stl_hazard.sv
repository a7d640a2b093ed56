// ============================================================================
// bind_stl_hazard.sv : binds the ordering checker into every selector
// ============================================================================

bind stl_sel stl_hazard_chk #(
    .HAS_FTAB (HAS_FTAB),
    .SLOT_W   (SLOT_W),
    .BKT_W    (BKT_W)
) u_hazard_chk (
    .clk              (clk),
    .rst              (rst),
    .in_valid         (in_valid),
    .in_ctx           (in_ctx),
    .in_need_sel      (in_need_sel),
    .in_sel_status    (in_sel_status),
    .in_sel_slot      (in_sel_slot),
    .keep_map0        (keep_map0),
    .keep_map1        (keep_map1),
    .idle_timeout     (idle_timeout),
    .close_timeout    (close_timeout),
    .view_stash       (view_stash),
    .view_inject_lost (view_inject_lost),
    .wb_bkt_a         (wb_bkt_a),
    .wb_bkt_b         (wb_bkt_b),
    .wb_new           (wb_new),
    .wb_entry         (wb_entry),
    .wb_inv           (wb_inv),
    .wb_scrub         (wb_scrub),
    .wb_scrub_data    (wb_scrub_data),
    .dec_valid        (dec_valid),
    .dec_data         (dec_data),
    .lost_stored      (ecc_lost & way_stored),
    .sync_active      (sync_active),
    .chg_valid        (chg_valid),
    .chg_mask         (chg_mask),
    .chg_stash        (chg_stash),
    .chg_state        (chg_state),
    .sop_added        (sop_added),
    .sop_removed      (sop_removed),
    .conn_inc_valid   (conn_inc_valid),
    .conn_inc_slot    (conn_inc_slot),
    .conn_dec_valid   (conn_dec_valid),
    .conn_dec_slot    (conn_dec_slot)
);
