// ============================================================================
// bind_stl_ftab.sv : binds the flow table checker into every flow table
// ============================================================================

bind stl_ftab stl_ftab_chk #(
    .BKT_W (BKT_W)
) u_ftab_chk (
    .clk             (clk),
    .rst             (rst),
    .ftab_init_done  (ftab_init_done),
    .in_valid        (in_valid),
    .in_ctx          (in_ctx),
    .ecc_inject_arm  (ecc_inject_arm),
    .ecc_inject_done (ecc_inject_done),
    .way_write_any   (way_write_any),
    .view_way_data   (view_way_data),
    .view_way_lost   (view_way_lost),
    .wb_bkt_a        (wb_bkt_a),
    .wb_bkt_b        (wb_bkt_b),
    .wb_new          (wb_new),
    .wb_entry        (wb_entry),
    .wb_new_flow     (wb_new_flow),
    .wb_inv          (wb_inv),
    .wb_scrub        (wb_scrub),
    .wb_scrub_data   (wb_scrub_data),
    .out_valid       (out_valid),
    .out_ctx         (out_ctx),
    .out_need_sel    (out_need_sel)
);
