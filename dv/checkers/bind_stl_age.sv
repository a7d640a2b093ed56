// ============================================================================
// bind_stl_age.sv : binds the scanner checker into every scanner
// ============================================================================

bind stl_age stl_age_chk #(
    .BKT_W (BKT_W)
) u_age_chk (
    .clk             (clk),
    .rst             (rst),
    .init_done       (init_done),
    .scan_interval   (scan_interval),
    .walk_intvl      (walk_intvl),
    .walk_start      (walk_start),
    .walk_gen        (walk_gen),
    .walk_abort      (walk_abort),
    .walk_room       (walk_room),
    .scan_mode       (scan_mode),
    .walk_running    (walk_running),
    .restamp_running (restamp_running),
    .scan_req_valid  (scan_req_valid),
    .scan_req_flags  (scan_req_flags),
    .scan_block      (scan_block),
    .scan_grant      (scan_grant)
);
