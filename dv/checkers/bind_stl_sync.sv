// ============================================================================
// bind_stl_sync.sv : binds the state sync checkers into the sync unit
// ============================================================================

bind stl_sync stl_sync_chk #(
    .HAS_FTAB (HAS_FTAB)
) u_sync_chk (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .role          (role_reg),
    .m_sync_tvalid (m_sync_tvalid),
    .m_sync_tready (m_sync_tready),
    .m_sync_tdata  (m_sync_tdata),
    .s_sync_tvalid (s_sync_tvalid),
    .s_sync_tready (s_sync_tready),
    .sop_valid     (sop_valid),
    .sop_ready     (sop_ready),
    .sop_data      (sop_data),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_data       (ev_data),
    .lookup_hold   (lookup_hold),
    .draining      (draining),
    .scan_mode     (scan_mode),
    .walk_start    (walk_start),
    .walk_abort    (walk_abort),
    .scnt_flat     (scnt_flat),
    .sync_timeout  (sync_timeout),
    .walk_running  (walk_running),
    .walk_room     (walk_room),
    .scan_grant    (scan_grant),
    .active_state  (active_state),
    .stalled       (stalled),
    .count_pulse   (count_pulse),
    .ev_in0        (ev_in0_reg),
    .ev_in1        (ev_in1_reg),
    .ev_lost       (ev_lost),
    .role_wr_valid (role_wr_valid)
);

bind stl_sync_queue stl_sync_queue_chk #(
    .BKT_W (BKT_W)
) u_sync_queue_chk (
    .clk         (clk),
    .rst         (rst),
    .flush       (flush),
    .in_valid    (in_valid_reg),
    .in_mask     (in_mask_reg),
    .in_bkt_a    (in_bkt_a_reg),
    .in_bkt_b    (in_bkt_b_reg),
    .in_stash    (in_stash_reg),
    .in_state    (in_state_reg),
    .enqueue     (enqueue),
    .drop        (drop_now),
    .drop_count  (drop_count_now),
    .lane_full   (lane_full),
    .mask_push   (enqueue),
    .mask_ready  (mask_ready),
    .stage_push  (stage_push),
    .stage_ready (stage_in_ready),
    .head_valid  (head_valid),
    .head_pop    (head_pop),
    .head_item   (head_item),
    .head_fields (head_fields)
);

bind stl_sync_emit stl_sync_emit_chk u_sync_emit_chk (
    .clk           (clk),
    .rst           (rst),
    .skip          (skip),
    .active_load   (active_load),
    .m_sync_tvalid (m_sync_tvalid),
    .m_sync_tready (m_sync_tready),
    .m_sync_tdata  (m_sync_tdata)
);
