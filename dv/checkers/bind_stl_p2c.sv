// ============================================================================
// bind_stl_p2c.sv : binds the sampler checkers into every sampler
// ============================================================================

bind stl_p2c stl_p2c_chk #(
    .HAS_TREE (HAS_TREE),
    .SLOT_W   (SLOT_W)
) u_p2c_chk (
    .clk            (clk),
    .rst            (rst),
    .in_valid       (in_valid),
    .in_ctx         (in_ctx),
    .in_need_sel    (in_need_sel),
    .sample_start   (sample_start),
    .list_rd_en     (list_rd_en),
    .state_rd_en    (state_rd_en),
    .up_map0        (up_map0),
    .up_map1        (up_map1),
    .full_map0      (full_map0),
    .full_map1      (full_map1),
    .full_chg_valid (full_chg_valid),
    .full_chg_slot  (full_chg_slot),
    .full_chg_old0  (full_chg_old0),
    .full_chg_old1  (full_chg_old1),
    .out_valid      (out_valid),
    .out_valid_copy (out_valid_copy),
    .out_ctx        (out_ctx),
    .out_need_sel   (out_need_sel),
    .out_sel_status (out_sel_status),
    .out_sel_slot   (out_sel_slot)
);

bind stl_p2c_key stl_p2c_key_chk u_key_chk (
    .clk        (clk),
    .run        (run),
    .load4      (load4_reg),
    .ecn4       (ecn4_reg),
    .pend4      (pend4_reg),
    .gain       (gain),
    .pend_shift (pend_shift),
    .key_sat    (key_sat)
);
