// ============================================================================
// bind_stl_tel.sv : binds the telemetry checker into the telemetry unit
// ============================================================================

bind stl_tel stl_tel_chk #(
    .SLOT_W (SLOT_W)
) u_tel_chk (
    .clk              (clk),
    .rst              (rst),
    .s_tel_tvalid     (s_tel_tvalid),
    .s_tel_tready     (s_tel_tready),
    .init_done        (init_done),
    .tel_init_done    (tel_init_done),
    .tel_wr_valid     (tel_wr_valid),
    .tel_wr_ready     (tel_wr_ready),
    .tel_wr_kind      (tel_wr_kind),
    .tel_wr_slot      (tel_wr_slot),
    .tel_wr_load_en   (tel_wr_load_en),
    .tel_wr_load      (tel_wr_load),
    .cnt_tel_accept   (cnt_tel_accept),
    .cnt_tel_old      (cnt_tel_old),
    .cnt_tel_unmapped (cnt_tel_unmapped),
    .rec_push         (r3_take),
    .rec_space        (rec_space),
    .out_push         (u_slot.out_push),
    .out_space        (u_slot.out_space),
    .rec_ok           (rec_ok),
    .rec_grant        (rec_grant),
    .sweep_ok         (sweep_ok),
    .sweep_grant      (sweep_grant),
    .op_valid         (op_valid),
    .op_kind          (op_kind),
    .op_slot          (op_slot),
    .hold_valid       (hold_valid),
    .hold_slot        (hold_slot)
);
