// ============================================================================
// bind_stl_ingress.sv : binds the ingress checker into the ingress
// ============================================================================

bind stl_ingress stl_ingress_chk #(
    .HAS_FTAB (HAS_FTAB),
    .BKT_W    (BKT_W)
) u_ingress_chk (
    .clk               (clk),
    .rst               (rst),
    .s_lookup_tvalid   (s_lookup_tvalid),
    .s_lookup_tready   (s_lookup_tready),
    .init_done         (init_done),
    .ingress_init_done (ingress_init_done),
    .credit_ok         (credit_ok),
    .tick              (tick),
    .ftick             (ftick),
    .scan_interval     (scan_interval),
    .scan_force        (scan_force),
    .scan_req_valid    (scan_req_valid),
    .scan_req_index    (scan_req_index),
    .scan_grant        (scan_grant),
    .scan_req_flags    (scan_req_flags),
    .scan_block        (scan_block),
    .walk_running      (walk_running),
    .walk_intvl        (walk_intvl),
    .lookup_hold       (lookup_hold),
    .sop_valid         (sop_valid),
    .sop_ready         (sop_ready),
    .sop_data          (sop_data),
    .lookup_accept     (lookup_accept),
    .out_valid         (out_valid),
    .out_ram_valid     (out_ram_valid),
    .out_ctx           (out_ctx)
);
