// ============================================================================
// bind_stl_top.sv : binds the flowlet tick checker into the top level
// ============================================================================

bind stl_top stl_ftick_chk #(
    .HAS_FTAB (HAS_FTAB)
) u_ftick_chk (
    .clk            (clk),
    .rst            (rst),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_bvalid  (s_axil_bvalid),
    .ing_valid      (ing_valid),
    .ing_ctx        (ing_ctx)
);
