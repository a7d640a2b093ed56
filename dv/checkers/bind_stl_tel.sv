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
    .r3_take          (r3_take),
    .r3_entries       ({r3_map_reg[3*ENTRY_W + SLOT_W], r3_map_reg[2*ENTRY_W + SLOT_W],
                        r3_map_reg[1*ENTRY_W + SLOT_W], r3_map_reg[0*ENTRY_W + SLOT_W]}),
    .fan_valid        (fan_valid_reg),
    .rec_grant        (rec_grant),
    .rec_last         (rec_last),
    .credit_ok        (credit_ok),
    .out_push         (u_slot.out_push),
    .out_space        (u_slot.out_space),
    .tslot_push       (c1_is_tslot),
    .tslot_space      (tslot_space),
    .tslot_valid      (tslot_valid),
    .tslot_grant      (tslot_grant),
    .sweep_req        (sweep_req),
    .sweep_grant      (sweep_grant),
    .op_valid         (op_valid),
    .op_kind          (op_kind),
    .op_slot          (op_slot),
    .hold_valid       (hold_valid),
    .hold_slot        (hold_slot)
);
