// ============================================================================
// stl_csr.v : control plane, registers and command engine
// ============================================================================
`include "stl_defs.vh"

module stl_csr #(
    parameter HAS_TREE   = 1,
    parameter HAS_WEIGHT = 1,
    parameter HAS_ECC    = 1,
    parameter HAS_FTAB   = 1,
    parameter SLOT_W     = 12,
    parameter POOL_W     = 8,
    parameter BKT_W      = 13
) (
    input  wire                         clk,
    input  wire                         rst,

    // AXI4-Lite registers
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [`STL_AXIL_ADDR_W-1:0]  s_axil_awaddr,
    input  wire [2:0]                   s_axil_awprot,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    input  wire [31:0]                  s_axil_wdata,
    input  wire [3:0]                   s_axil_wstrb,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    output wire [1:0]                   s_axil_bresp,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    input  wire [`STL_AXIL_ADDR_W-1:0]  s_axil_araddr,
    input  wire [2:0]                   s_axil_arprot,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire [31:0]                  s_axil_rdata,
    output wire [1:0]                   s_axil_rresp,

    // Initialization
    input  wire                         init_done,
    output wire                         csr_init_done,

    // Configuration bus
    output wire                         cfg_valid,
    output wire [`STL_CFG_KIND_W-1:0]   cfg_kind,
    output wire                         cfg_copy,
    output wire [`STL_CFG_ADDR_W-1:0]   cfg_addr,
    output wire [`STL_CFG_DATA_W-1:0]   cfg_data,

    // Tunables
    output wire [31:0]                  tick_period,
    output wire [`STL_TICK_W-1:0]       idle_timeout,
    output wire [`STL_TICK_W-1:0]       close_timeout,
    output wire [15:0]                  scan_interval,
    output wire [4:0]                   tel_scale,
    output wire [3:0]                   pend_shift,
    output wire [3:0]                   tree_pend_shift,
    output wire [15:0]                  stale_rate,
    output wire [`STL_EVENT_MASK_W-1:0] event_mask,
    output wire [31:0]                  flowlet_tick_period,
    output wire                         flowlet_restart,
    output wire [15:0]                  scan_force,
    output wire [31:0]                  ramp_period,
    output wire                         ramp_restart,

    // Error injection
    output wire                         ecc_inject_arm,
    output wire [6:0]                   ecc_inject_bit_a,
    output wire [6:0]                   ecc_inject_bit_b,
    output wire                         ecc_inject_double,
    input  wire                         ecc_inject_done,

    // Aging status
    input  wire [`STL_TICK_W-1:0]       tick,
    input  wire [`STL_FTICK_W-1:0]      ftick,
    input  wire [31:0]                  scan_passes,

    // Counters and snapshot
    input  wire [`STL_GCNT*`STL_CNT_W-1:0] gcnt_flat,
    output wire                         cnt_rd_valid,
    output wire [3:0]                   cnt_rd_group,
    output wire [11:0]                  cnt_rd_index,
    input  wire                         cnt_rd_done,
    input  wire [`STL_CNT_W-1:0]        cnt_rd_data,
    output wire                         snap_req,
    input  wire                         snap_done,
    input  wire [`STL_CNT_W-1:0]        tel_kind_count,

    // Connection counts and slow-start
    input  wire [15:0]                  ramp_time,
    output wire                         win_rd_valid,
    output wire [SLOT_W-1:0]            win_rd_slot,
    input  wire                         win_rd_done,
    input  wire [`STL_CONN_CNT_W-1:0]   win_count,
    input  wire [`STL_CONN_LIM_W-1:0]   win_limit0,
    input  wire [`STL_CONN_LIM_W-1:0]   win_limit1,
    input  wire [`STL_CONN_STAGE_W-1:0] win_stage,
    input  wire                         win_ramping,
    input  wire                         win_armed,
    input  wire [2:0]                   win_ramp,
    input  wire                         win_full0,
    input  wire                         win_full1,

    // State sync
    output wire                         role_wr_valid,
    output wire [1:0]                   role_wr_data,
    output wire                         walk_req,
    output wire [15:0]                  sync_hb,
    output wire [15:0]                  sync_status_period,
    output wire [15:0]                  sync_timeout,
    output wire [15:0]                  walk_intvl,
    input  wire [31:0]                  sync_status,
    input  wire [31:0]                  sync_seq,
    input  wire [31:0]                  sync_peer,
    input  wire [`STL_SCNT*32-1:0]      scnt_flat
);

    // Protection and strobes carry no meaning for this slave
    wire unused_axil = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_wstrb};

    wire        cmd_valid;
    wire [63:0] cmd_data;
    wire        cmd_pop;
    wire        engine_busy;
    wire        done_valid;
    wire        err_valid;
    wire [7:0]  err_code;
    wire [63:0] err_command;

    // ------------------------------------------------------------------------
    // Registers and command queue
    // ------------------------------------------------------------------------
    stl_csr_axil #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_ECC    (HAS_ECC),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W),
        .BKT_W      (BKT_W)
    ) u_axil (
        .clk               (clk),
        .rst               (rst),
        .s_axil_awvalid    (s_axil_awvalid),
        .s_axil_awready    (s_axil_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_wvalid     (s_axil_wvalid),
        .s_axil_wready     (s_axil_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_bvalid     (s_axil_bvalid),
        .s_axil_bready     (s_axil_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (s_axil_arvalid),
        .s_axil_arready    (s_axil_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_rvalid     (s_axil_rvalid),
        .s_axil_rready     (s_axil_rready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .init_done         (init_done),
        .cmd_valid         (cmd_valid),
        .cmd_data          (cmd_data),
        .cmd_pop           (cmd_pop),
        .engine_busy       (engine_busy),
        .done_valid        (done_valid),
        .err_valid         (err_valid),
        .err_code          (err_code),
        .err_command       (err_command),
        .tick_period       (tick_period),
        .idle_timeout      (idle_timeout),
        .close_timeout     (close_timeout),
        .scan_interval     (scan_interval),
        .tel_scale         (tel_scale),
        .pend_shift        (pend_shift),
        .tree_pend_shift   (tree_pend_shift),
        .stale_rate        (stale_rate),
        .event_mask        (event_mask),
        .flowlet_tick_period (flowlet_tick_period),
        .flowlet_restart   (flowlet_restart),
        .scan_force        (scan_force),
        .ramp_period       (ramp_period),
        .ramp_restart      (ramp_restart),
        .ecc_inject_arm    (ecc_inject_arm),
        .ecc_inject_bit_a  (ecc_inject_bit_a),
        .ecc_inject_bit_b  (ecc_inject_bit_b),
        .ecc_inject_double (ecc_inject_double),
        .ecc_inject_done   (ecc_inject_done),
        .tick              (tick),
        .ftick             (ftick),
        .scan_passes       (scan_passes),
        .gcnt_flat         (gcnt_flat),
        .cnt_rd_valid      (cnt_rd_valid),
        .cnt_rd_group      (cnt_rd_group),
        .cnt_rd_index      (cnt_rd_index),
        .cnt_rd_done       (cnt_rd_done),
        .cnt_rd_data       (cnt_rd_data),
        .snap_done         (snap_done),
        .tel_kind_count    (tel_kind_count),
        .ramp_time         (ramp_time),
        .win_rd_valid      (win_rd_valid),
        .win_rd_slot       (win_rd_slot),
        .win_rd_done       (win_rd_done),
        .win_count         (win_count),
        .win_limit0        (win_limit0),
        .win_limit1        (win_limit1),
        .win_stage         (win_stage),
        .win_ramping       (win_ramping),
        .win_armed         (win_armed),
        .win_ramp          (win_ramp),
        .win_full0         (win_full0),
        .win_full1         (win_full1),
        .role_wr_valid     (role_wr_valid),
        .role_wr_data      (role_wr_data),
        .walk_req          (walk_req),
        .sync_hb           (sync_hb),
        .sync_status_period (sync_status_period),
        .sync_timeout      (sync_timeout),
        .walk_intvl        (walk_intvl),
        .sync_status       (sync_status),
        .sync_seq          (sync_seq),
        .sync_peer         (sync_peer),
        .scnt_flat         (scnt_flat)
    );

    // ------------------------------------------------------------------------
    // Command engine
    // ------------------------------------------------------------------------
    stl_csr_engine #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W)
    ) u_engine (
        .clk           (clk),
        .rst           (rst),
        .init_done     (init_done),
        .csr_init_done (csr_init_done),
        .cmd_valid     (cmd_valid),
        .cmd_data      (cmd_data),
        .cmd_pop       (cmd_pop),
        .busy          (engine_busy),
        .done_valid    (done_valid),
        .err_valid     (err_valid),
        .err_code      (err_code),
        .err_command   (err_command),
        .cfg_valid     (cfg_valid),
        .cfg_kind      (cfg_kind),
        .cfg_copy      (cfg_copy),
        .cfg_addr      (cfg_addr),
        .cfg_data      (cfg_data),
        .scan_passes   (scan_passes),
        .snap_req      (snap_req),
        .snap_done     (snap_done)
    );

endmodule
