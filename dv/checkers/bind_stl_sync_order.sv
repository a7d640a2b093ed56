// ============================================================================
// bind_stl_sync_order.sv : binds the record order checker into the sync unit
// ============================================================================

bind stl_sync stl_sync_order_chk #(
    .BKT_W (BKT_W)
) u_sync_order_chk (
    .clk            (clk),
    .rst            (rst),
    .active         (is_active),
    .chg_valid      (chg_valid),
    .chg_mask       (chg_mask),
    .chg_bkt_a      (chg_bkt_a),
    .chg_bkt_b      (chg_bkt_b),
    .chg_stash      (chg_stash),
    .chg_state      (chg_state),
    .chg_walk       (chg_walk),
    .chg_walk_first (chg_walk_first),
    .chg_walk_last  (chg_walk_last),
    .chg_walk_gen   (chg_walk_gen),
    .walk_start     (walk_start),
    .walk_gen       (walk_gen),
    .drop           (drop),
    .m_sync_tvalid  (m_sync_tvalid),
    .m_sync_tready  (m_sync_tready),
    .m_sync_tdata   (m_sync_tdata),
    .scnt_flat      (scnt_flat)
);
