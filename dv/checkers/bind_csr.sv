// ============================================================================
// bind_csr.sv : binds the register port checker into the control plane
// ============================================================================

bind stl_csr stl_csr_chk #(
    .HAS_FTAB (HAS_FTAB),
    .SLOT_W   (SLOT_W),
    .POOL_W   (POOL_W)
) u_csr_chk (
    .clk            (clk),
    .rst            (rst),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .init_done      (init_done),
    .csr_init_done  (csr_init_done),
    .queue_level    (u_axil.queue_level),
    .cmd_pop        (cmd_pop),
    .engine_busy    (engine_busy),
    .done_valid     (done_valid),
    .win_rd_valid   (win_rd_valid),
    .win_rd_done    (win_rd_done),
    .cfg_valid      (cfg_valid),
    .cfg_kind       (cfg_kind),
    .cfg_addr       (cfg_addr),
    .cfg_data       (cfg_data),
    .role_wr_valid  (role_wr_valid),
    .role_wr_data   (role_wr_data),
    .walk_req       (walk_req)
);
