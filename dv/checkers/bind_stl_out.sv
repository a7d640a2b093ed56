// ============================================================================
// bind_stl_out.sv : binds the output checker into the output unit
// ============================================================================

bind stl_out stl_out_chk u_out_chk (
    .clk               (clk),
    .rst               (rst),
    .out_init_done     (out_init_done),
    .lookup_accept     (lookup_accept),
    .credit_ok         (credit_ok),
    .dec_valid         (dec_valid),
    .dec_ready         (dec_ready),
    .queue_count       (queue_count),
    .dec_out_valid     (dec_out_valid_reg),
    .m_decision_tvalid (m_decision_tvalid),
    .m_decision_tready (m_decision_tready),
    .m_decision_tdata  (m_decision_tdata),
    .m_event_tvalid    (m_event_tvalid),
    .m_event_tready    (m_event_tready),
    .m_event_tdata     (m_event_tdata),
    .ev0_valid         (ev0_valid),
    .ev0_data          (ev0_data),
    .ev1_valid         (ev1_valid),
    .ev1_data          (ev1_data),
    .ev2_valid         (ev2_valid),
    .ev2_ready         (ev2_ready),
    .ev2_data          (ev2_data),
    .event_mask        (event_mask),
    .event_drops       (event_drops),
    .ev2_lost          (ev2_lost),
    .gcnt_flat         (gcnt_flat),
    .event_level       (event_level),
    .cnt_rd_valid      (cnt_rd_valid),
    .cnt_rd_done       (cnt_rd_done),
    .snap_req          (snap_req),
    .snap_done         (snap_done)
);
