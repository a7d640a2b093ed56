// ============================================================================
// stl_top.v : Stilton-LB layer-4 load balancer top level
// ============================================================================
`include "stl_defs.vh"

module stl_top #(
    parameter HAS_TREE   = `STL_DEF_HAS_TREE,
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    parameter HAS_ECC    = `STL_DEF_HAS_ECC,
    parameter HAS_FTAB   = `STL_DEF_HAS_FTAB,
    parameter SLOT_W     = `STL_DEF_SLOT_W,
    parameter POOL_W     = `STL_DEF_POOL_W,
    parameter BKT_W      = `STL_DEF_BKT_W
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

    // Lookup stream
    input  wire                         s_lookup_tvalid,
    output wire                         s_lookup_tready,
    input  wire [`STL_LK_W-1:0]         s_lookup_tdata,

    // Decision stream
    output wire                         m_decision_tvalid,
    input  wire                         m_decision_tready,
    output wire [`STL_DEC_W-1:0]        m_decision_tdata,

    // Telemetry stream
    input  wire                         s_tel_tvalid,
    output wire                         s_tel_tready,
    input  wire [`STL_TEL_W-1:0]        s_tel_tdata,

    // Event stream
    output wire                         m_event_tvalid,
    input  wire                         m_event_tready,
    output wire [`STL_EV_W-1:0]         m_event_tdata,

    // State sync streams
    output wire                         m_sync_tvalid,
    input  wire                         m_sync_tready,
    output wire [`STL_SYNC_W-1:0]       m_sync_tdata,
    input  wire                         s_sync_tvalid,
    output wire                         s_sync_tready,
    input  wire [`STL_SYNC_W-1:0]       s_sync_tdata
);

    localparam N_SLOTS = (1 << SLOT_W);
    localparam ROW_W   = SLOT_W - `STL_BANK_W;

    // ------------------------------------------------------------------------
    // Initialization
    // ------------------------------------------------------------------------
    wire csr_init_done;
    wire ingress_init_done;
    wire ftab_init_done;
    wire tel_init_done;
    wire load_init_done;
    wire ttree_init_done;
    wire out_init_done;
    wire conn_init_done;
    wire init_done;

    assign init_done = csr_init_done && ingress_init_done && ftab_init_done &&
                       tel_init_done && load_init_done && ttree_init_done &&
                       out_init_done && conn_init_done;

    // ------------------------------------------------------------------------
    // Configuration bus and tunables
    // ------------------------------------------------------------------------
    wire                          cfg_valid;
    wire [`STL_CFG_KIND_W-1:0]    cfg_kind;
    wire                          cfg_copy;
    wire [`STL_CFG_ADDR_W-1:0]    cfg_addr;
    wire [`STL_CFG_DATA_W-1:0]    cfg_data;

    wire [31:0]                   tick_period;
    wire [`STL_TICK_W-1:0]        idle_timeout;
    wire [`STL_TICK_W-1:0]        close_timeout;
    wire [15:0]                   scan_interval;
    wire [4:0]                    tel_scale;
    wire [3:0]                    pend_shift;
    wire [3:0]                    tree_pend_shift;
    wire [15:0]                   stale_rate;
    wire [`STL_EVENT_MASK_W-1:0]  event_mask;
    wire [31:0]                   flowlet_tick_period;
    wire                          flowlet_restart;
    wire [15:0]                   scan_force;
    wire [31:0]                   ramp_period;
    wire                          ramp_restart;
    wire [15:0]                   ramp_time;

    wire                          ecc_inject_arm;
    wire [6:0]                    ecc_inject_bit_a;
    wire [6:0]                    ecc_inject_bit_b;
    wire                          ecc_inject_double;
    wire                          ecc_inject_done;

    wire [`STL_TICK_W-1:0]        tick;
    wire [`STL_FTICK_W-1:0]       ftick;
    wire [31:0]                   scan_passes;

    // ------------------------------------------------------------------------
    // Counters and snapshot
    // ------------------------------------------------------------------------
    wire [`STL_GCNT*`STL_CNT_W-1:0] gcnt_flat;
    wire                          cnt_rd_valid;
    wire [3:0]                    cnt_rd_group;
    wire [11:0]                   cnt_rd_index;
    wire                          cnt_rd_done;
    wire [`STL_CNT_W-1:0]         cnt_rd_data;
    wire                          snap_req;
    wire                          snap_done;

    // ------------------------------------------------------------------------
    // State sync
    // ------------------------------------------------------------------------
    wire                          role_wr_valid;
    wire [1:0]                    role_wr_data;
    wire                          walk_req;
    wire [15:0]                   sync_hb;
    wire [15:0]                   sync_status_period;
    wire [15:0]                   sync_timeout;
    wire [15:0]                   walk_intvl;
    wire [31:0]                   sync_status;
    wire [31:0]                   sync_seq;
    wire [31:0]                   sync_peer;
    wire [`STL_SCNT*32-1:0]       scnt_flat;
    wire                          sync_ev_valid;
    wire                          sync_ev_ready;
    wire [`STL_EV_W-1:0]          sync_ev_data;
    wire [1:0]                    sync_ev_lost;
    wire                          gcnt_sync_added;
    wire                          gcnt_sync_removed;

    wire                          chg_valid;
    wire [`STL_SQ_LANES-1:0]      chg_mask;
    wire [BKT_W-1:0]              chg_bkt_a;
    wire [BKT_W-1:0]              chg_bkt_b;
    wire [`STL_STASH_W-1:0]       chg_stash;
    wire [`STL_SQ_LANES*`STL_SF_W-1:0] chg_state;
    wire                          chg_walk;
    wire                          chg_walk_first;
    wire                          chg_walk_last;
    wire [7:0]                    chg_walk_gen;

    wire                          sop_valid;
    wire                          sop_ready;
    wire [`STL_SOP_W-1:0]         sop_data;
    wire                          sop_done;
    wire                          sop_added;
    wire                          sop_removed;
    wire                          ecc_lost_any;
    wire                          lookup_hold;
    wire                          sync_active;

    wire                          walk_start;
    wire [7:0]                    walk_gen;
    wire                          walk_abort;
    wire                          walk_room;
    wire                          walk_slot_room;
    wire                          slot_block;
    wire [1:0]                    scan_mode;
    wire                          walk_running;
    wire                          restamp_running;

    // ------------------------------------------------------------------------
    // Lookup pipeline
    // ------------------------------------------------------------------------
    wire                          credit_ok;
    wire                          lookup_accept;
    wire                          scan_req_valid;
    wire [BKT_W-1:0]              scan_req_index;
    wire [`STL_SCAN_FLAGS_W-1:0]  scan_req_flags;
    wire                          scan_block;
    wire                          scan_grant;

    wire                          ing_valid;
    wire [`STL_LOC_WAYS-1:0]      ing_ram_valid;
    wire [`STL_CTX_W-1:0]         ing_ctx;

    wire                          ftab_valid;
    wire [`STL_CTX_W-1:0]         ftab_ctx;
    wire                          ftab_need_sel;

    wire                          p2c_in_valid;
    wire [`STL_CTX_W-1:0]         p2c_in_ctx;
    wire                          p2c_in_need_sel;

    wire                          p2c_valid;
    wire [`STL_VIEW_COPIES-1:0]   p2c_valid_copy;
    wire [`STL_CTX_W-1:0]         p2c_ctx;
    wire                          p2c_need_sel;
    wire [2:0]                    p2c_sel_status;
    wire [SLOT_W-1:0]             p2c_sel_slot;

    wire                          dec_valid;
    wire [`STL_DEC_W-1:0]         dec_data;

    wire                          ftab_ev_valid;
    wire [`STL_EV_W-1:0]          ftab_ev_data;
    wire [3:0]                    ftab_ecc_corr_count;
    wire                          sel_ev_valid;
    wire [`STL_EV_W-1:0]          sel_ev_data;

    wire                          cnt_valid;
    wire [POOL_W-1:0]             cnt_pool;
    wire [SLOT_W-1:0]             cnt_slot;
    wire [`STL_CF_W-1:0]          cnt_flags;
    wire                          gcnt_inserted;
    wire [3:0]                    gcnt_aged;
    wire [3:0]                    gcnt_closed;
    wire                          gcnt_reset;
    wire                          gcnt_evicted;
    wire [3:0]                    gcnt_ecc_lost;
    wire [3:0]                    gcnt_purged;
    wire                          gcnt_scan;

    wire                          tel_cnt_accept;
    wire                          tel_cnt_old;
    wire                          tel_cnt_unmapped;
    wire                          tel_cnt_kind;
    wire [`STL_CNT_W-1:0]         tel_kind_count;

    // ------------------------------------------------------------------------
    // Member state
    // ------------------------------------------------------------------------
    wire [N_SLOTS-1:0]            up_map0;
    wire [N_SLOTS-1:0]            up_map1;
    wire [N_SLOTS-1:0]            keep_map0;
    wire [N_SLOTS-1:0]            keep_map1;
    wire [N_SLOTS-1:0]            stale_map;

    wire [`STL_BANKS-1:0]         list_rd_en;
    wire                          list_rd_copy;
    wire [`STL_BANKS*ROW_W-1:0]   list_rd_row;
    wire [`STL_BANKS*ROW_W-1:0]   list_rd_data;
    wire [`STL_BANKS-1:0]         state_rd_en;
    wire                          state_rd_copy;
    wire [`STL_BANKS*ROW_W-1:0]   state_rd_row;
    wire [`STL_BANKS*`STL_LOAD_W-1:0]   state_rd_load;
    wire [`STL_BANKS*`STL_LOAD_W-1:0]   state_rd_ecn;
    wire [`STL_BANKS*`STL_PEND_W-1:0]   state_rd_pend;
    wire [`STL_BANKS*`STL_WEIGHT_W-1:0] state_rd_weight;

    wire                          pend_inc_valid;
    wire [SLOT_W-1:0]             pend_inc_slot;

    wire                          tel_wr_valid;
    wire                          tel_wr_ready;
    wire                          tel_wr_kind;
    wire [SLOT_W-1:0]             tel_wr_slot;
    wire                          tel_wr_load_en;
    wire [`STL_LOAD_W-1:0]        tel_wr_load;
    wire                          tel_wr_ecn_en;
    wire [`STL_LOAD_W-1:0]        tel_wr_ecn;
    wire                          tel_wr_fresh;
    wire                          tel_wr_retire;
    wire                          tel_wr_pclear;

    wire                          tree_upd_valid;
    wire [SLOT_W-1:0]             tree_upd_slot;
    wire [POOL_W-1:0]             tree_upd_pool;
    wire                          tree_upd_root_en;
    wire [`STL_LEVEL_W-1:0]       tree_upd_level;
    wire [`STL_TVAL_W-1:0]        tree_upd_value;

    wire [POOL_W-1:0]             root_pool;
    wire [`STL_NODE_W-1:0]        root_value;

    // ------------------------------------------------------------------------
    // Connection counts
    // ------------------------------------------------------------------------
    wire                          conn_inc_valid;
    wire [SLOT_W-1:0]             conn_inc_slot;
    wire                          conn_dec_valid;
    wire [SLOT_W-1:0]             conn_dec_slot;
    wire                          conn_scan_valid;
    wire [SLOT_W-1:0]             conn_scan_slot;

    wire [N_SLOTS-1:0]            full_map0;
    wire [N_SLOTS-1:0]            full_map1;
    wire [3:0]                    full_chg_valid;
    wire [4*SLOT_W-1:0]           full_chg_slot;
    wire [3:0]                    full_chg_old0;
    wire [3:0]                    full_chg_old1;

    wire                          win_rd_valid;
    wire [SLOT_W-1:0]             win_rd_slot;
    wire                          win_rd_done;
    wire [`STL_CONN_CNT_W-1:0]    win_count;
    wire [`STL_CONN_LIM_W-1:0]    win_limit0;
    wire [`STL_CONN_LIM_W-1:0]    win_limit1;
    wire [`STL_CONN_STAGE_W-1:0]  win_stage;
    wire                          win_ramping;
    wire                          win_armed;
    wire [2:0]                    win_ramp;
    wire                          win_full0;
    wire                          win_full1;

    // ------------------------------------------------------------------------
    // Flow table to selector
    // ------------------------------------------------------------------------

    wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       view_way_data;
    wire [`STL_LOC_WAYS-1:0]                  view_way_hit;
    wire [`STL_LOC_WAYS-1:0]                  view_way_corr;
    wire [`STL_LOC_WAYS-1:0]                  view_way_lost;
    wire [`STL_LOC_WAYS-1:0]                  view_way_stored;
    wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] view_way_syndrome;
    wire [1:0]                                view_key_eq;
    wire [1:0]                                view_bkt_a_eq;
    wire [1:0]                                view_bkt_b_eq;
    wire [`STL_STASH*`STL_ENT_W-1:0]          view_stash;
    wire                                      view_inject_corr;
    wire                                      view_inject_lost;
    wire                                      view_inject_stored;
    wire [`STL_ENT_CHECK_W-1:0]               view_inject_syndrome;

    // The minimal build has no table to take the selector's writes
    // verilator lint_off UNUSEDSIGNAL
    wire [BKT_W-1:0]                          wb_bkt_a;
    wire [BKT_W-1:0]                          wb_bkt_b;
    wire [`STL_LOC_N-1:0]                     wb_new;
    wire [`STL_ENT_W-1:0]                     wb_entry;
    wire                                      wb_new_flow;
    wire [`STL_LOC_N-1:0]                     wb_inv;
    wire                                      wb_restamp;
    wire [`STL_LOC_WAYS-1:0]                  wb_scrub;
    wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       wb_scrub_data;
    wire                                      wb_ecc_valid;
    wire [`STL_EV_W-1:0]                      wb_ecc_data;
    wire [3:0]                                wb_ecc_corr;
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Control and status registers
    // ------------------------------------------------------------------------
    stl_csr #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_ECC    (HAS_ECC),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W),
        .BKT_W      (BKT_W)
    ) u_csr (
        .clk               (clk),
        .rst               (rst),
        .s_axil_awvalid    (s_axil_awvalid),
        .s_axil_awready    (s_axil_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_awprot     (s_axil_awprot),
        .s_axil_wvalid     (s_axil_wvalid),
        .s_axil_wready     (s_axil_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_wstrb      (s_axil_wstrb),
        .s_axil_bvalid     (s_axil_bvalid),
        .s_axil_bready     (s_axil_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (s_axil_arvalid),
        .s_axil_arready    (s_axil_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_arprot     (s_axil_arprot),
        .s_axil_rvalid     (s_axil_rvalid),
        .s_axil_rready     (s_axil_rready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .init_done         (init_done),
        .csr_init_done     (csr_init_done),
        .cfg_valid         (cfg_valid),
        .cfg_kind          (cfg_kind),
        .cfg_copy          (cfg_copy),
        .cfg_addr          (cfg_addr),
        .cfg_data          (cfg_data),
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
        .snap_req          (snap_req),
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
    // Ingress
    // ------------------------------------------------------------------------
    stl_ingress #(
        .HAS_FTAB (HAS_FTAB),
        .SLOT_W   (SLOT_W),
        .POOL_W   (POOL_W),
        .BKT_W    (BKT_W)
    ) u_ingress (
        .clk               (clk),
        .rst               (rst),
        .s_lookup_tvalid   (s_lookup_tvalid),
        .s_lookup_tready   (s_lookup_tready),
        .s_lookup_tdata    (s_lookup_tdata),
        .init_done         (init_done),
        .ingress_init_done (ingress_init_done),
        .credit_ok         (credit_ok),
        .tick              (tick),
        .ftick             (ftick),
        .scan_interval     (scan_interval),
        .scan_force        (scan_force),
        .cfg_valid         (cfg_valid),
        .cfg_kind          (cfg_kind),
        .cfg_copy          (cfg_copy),
        .cfg_addr          (cfg_addr),
        .cfg_data          (cfg_data),
        .scan_req_valid    (scan_req_valid),
        .scan_req_index    (scan_req_index),
        .scan_req_flags    (scan_req_flags),
        .scan_block        (scan_block),
        .scan_grant        (scan_grant),
        .slot_block        (slot_block),
        .walk_running      (walk_running),
        .walk_intvl        (walk_intvl),
        .lookup_hold       (lookup_hold),
        .sop_valid         (sop_valid),
        .sop_ready         (sop_ready),
        .sop_data          (sop_data),
        .lookup_accept     (lookup_accept),
        .out_valid         (ing_valid),
        .out_ram_valid     (ing_ram_valid),
        .out_ctx           (ing_ctx)
    );

    // ------------------------------------------------------------------------
    // Flow table and aging
    // ------------------------------------------------------------------------
    generate
        if (HAS_FTAB != 0) begin : g_ftab
            stl_age #(
                .BKT_W (BKT_W)
            ) u_age (
                .clk            (clk),
                .rst            (rst),
                .init_done      (init_done),
                .tick_period    (tick_period),
                .flowlet_period (flowlet_tick_period),
                .flowlet_restart (flowlet_restart),
                .scan_interval  (scan_interval),
                .walk_intvl     (walk_intvl),
                .walk_start     (walk_start),
                .walk_gen       (walk_gen),
                .walk_abort     (walk_abort),
                .walk_room      (walk_room),
                .walk_slot_room (walk_slot_room),
                .scan_mode      (scan_mode),
                .walk_running   (walk_running),
                .restamp_running (restamp_running),
                .scan_req_valid (scan_req_valid),
                .scan_req_index (scan_req_index),
                .scan_req_flags (scan_req_flags),
                .scan_block     (scan_block),
                .slot_block     (slot_block),
                .scan_grant     (scan_grant),
                .tick           (tick),
                .ftick          (ftick),
                .scan_passes    (scan_passes)
            );

            stl_ftab #(
                .HAS_ECC (HAS_ECC),
                .SLOT_W  (SLOT_W),
                .POOL_W  (POOL_W),
                .BKT_W   (BKT_W)
            ) u_ftab (
                .clk               (clk),
                .rst               (rst),
                .ftab_init_done    (ftab_init_done),
                .in_valid          (ing_valid),
                .in_ram_valid      (ing_ram_valid),
                .in_ctx            (ing_ctx),
                .keep_map0         (keep_map0),
                .keep_map1         (keep_map1),
                .ecc_inject_arm    (ecc_inject_arm),
                .ecc_inject_bit_a  (ecc_inject_bit_a),
                .ecc_inject_bit_b  (ecc_inject_bit_b),
                .ecc_inject_double (ecc_inject_double),
                .ecc_inject_done   (ecc_inject_done),
                .ev_valid          (ftab_ev_valid),
                .ev_data           (ftab_ev_data),
                .ecc_corr_count    (ftab_ecc_corr_count),
                .view_way_data     (view_way_data),
                .view_way_hit      (view_way_hit),
                .view_way_corr     (view_way_corr),
                .view_way_lost     (view_way_lost),
                .view_way_stored   (view_way_stored),
                .view_way_syndrome (view_way_syndrome),
                .view_key_eq       (view_key_eq),
                .view_bkt_a_eq     (view_bkt_a_eq),
                .view_bkt_b_eq     (view_bkt_b_eq),
                .view_stash        (view_stash),
                .view_inject_corr  (view_inject_corr),
                .view_inject_lost  (view_inject_lost),
                .view_inject_stored (view_inject_stored),
                .view_inject_syndrome (view_inject_syndrome),
                .wb_bkt_a          (wb_bkt_a),
                .wb_bkt_b          (wb_bkt_b),
                .wb_new            (wb_new),
                .wb_entry          (wb_entry),
                .wb_new_flow       (wb_new_flow),
                .wb_inv            (wb_inv),
                .wb_restamp        (wb_restamp),
                .wb_scrub          (wb_scrub),
                .wb_scrub_data     (wb_scrub_data),
                .wb_ecc_valid      (wb_ecc_valid),
                .wb_ecc_data       (wb_ecc_data),
                .wb_ecc_corr       (wb_ecc_corr),
                .out_valid         (ftab_valid),
                .out_ctx           (ftab_ctx),
                .out_need_sel      (ftab_need_sel)
            );

            assign p2c_in_valid    = ftab_valid;
            assign p2c_in_ctx      = ftab_ctx;
            assign p2c_in_need_sel = ftab_need_sel;
        end else begin : g_no_ftab
            assign scan_req_valid      = 1'b0;
            assign scan_req_index      = {BKT_W{1'b0}};
            assign scan_req_flags      = {`STL_SCAN_FLAGS_W{1'b0}};
            assign scan_block          = 1'b0;
            assign slot_block          = 1'b0;
            assign walk_running        = 1'b0;
            assign restamp_running     = 1'b0;
            assign tick                = {`STL_TICK_W{1'b0}};
            assign ftick               = {`STL_FTICK_W{1'b0}};
            assign scan_passes         = 32'd0;
            assign ftab_init_done      = 1'b1;
            assign ecc_inject_done     = ecc_inject_arm;
            assign ftab_ev_valid       = 1'b0;
            assign ftab_ev_data        = {`STL_EV_W{1'b0}};
            assign ftab_ecc_corr_count = 4'd0;
            assign ftab_valid          = 1'b0;
            assign ftab_ctx            = {`STL_CTX_W{1'b0}};
            assign ftab_need_sel       = 1'b0;

            assign p2c_in_valid    = ing_valid;
            assign p2c_in_ctx      = ing_ctx;
            assign p2c_in_need_sel = ing_valid && !ing_ctx[`STL_CTX_SCAN] &&
                                     ing_ctx[`STL_CTX_PVALID];
            assign view_way_data     = {(`STL_LOC_WAYS*`STL_ENT_W){1'b0}};
            assign view_way_hit      = {`STL_LOC_WAYS{1'b0}};
            assign view_way_corr     = {`STL_LOC_WAYS{1'b0}};
            assign view_way_lost     = {`STL_LOC_WAYS{1'b0}};
            assign view_way_stored   = {`STL_LOC_WAYS{1'b0}};
            assign view_way_syndrome = {(`STL_LOC_WAYS*`STL_ENT_CHECK_W){1'b0}};
            assign view_key_eq       = 2'b00;
            assign view_bkt_a_eq     = 2'b00;
            assign view_bkt_b_eq     = 2'b00;
            assign view_stash        = {(`STL_STASH*`STL_ENT_W){1'b0}};
            assign view_inject_corr  = 1'b0;
            assign view_inject_lost  = 1'b0;
            assign view_inject_stored = 1'b0;
            assign view_inject_syndrome = {`STL_ENT_CHECK_W{1'b0}};

            wire unused_ram_valid = &{1'b0, ing_ram_valid};
            wire unused_flowlet   = &{1'b0, flowlet_tick_period, flowlet_restart};
            wire unused_walk      = &{1'b0, walk_start, walk_gen, walk_abort, walk_room, walk_slot_room,
                                      scan_mode};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Sampler
    // ------------------------------------------------------------------------
    stl_p2c #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W)
    ) u_p2c (
        .clk             (clk),
        .rst             (rst),
        .in_valid        (p2c_in_valid),
        .in_ctx          (p2c_in_ctx),
        .in_need_sel     (p2c_in_need_sel),
        .pend_shift      (pend_shift),
        .list_rd_en      (list_rd_en),
        .list_rd_copy    (list_rd_copy),
        .list_rd_row     (list_rd_row),
        .list_rd_data    (list_rd_data),
        .state_rd_en     (state_rd_en),
        .state_rd_copy   (state_rd_copy),
        .state_rd_row    (state_rd_row),
        .state_rd_load   (state_rd_load),
        .state_rd_ecn    (state_rd_ecn),
        .state_rd_pend   (state_rd_pend),
        .state_rd_weight (state_rd_weight),
        .up_map0         (up_map0),
        .up_map1         (up_map1),
        .stale_map       (stale_map),
        .full_map0       (full_map0),
        .full_map1       (full_map1),
        .full_chg_valid  (full_chg_valid),
        .full_chg_slot   (full_chg_slot),
        .full_chg_old0   (full_chg_old0),
        .full_chg_old1   (full_chg_old1),
        .root_pool       (root_pool),
        .root_value      (root_value),
        .out_valid       (p2c_valid),
        .out_valid_copy  (p2c_valid_copy),
        .out_ctx         (p2c_ctx),
        .out_need_sel    (p2c_need_sel),
        .out_sel_status  (p2c_sel_status),
        .out_sel_slot    (p2c_sel_slot)
    );

    // ------------------------------------------------------------------------
    // Selector
    // ------------------------------------------------------------------------
    stl_sel #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_ECC    (HAS_ECC),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W),
        .BKT_W      (BKT_W)
    ) u_sel (
        .clk            (clk),
        .rst            (rst),
        .in_valid       (p2c_valid),
        .in_valid_copy  (p2c_valid_copy),
        .in_ctx         (p2c_ctx),
        .in_need_sel    (p2c_need_sel),
        .in_sel_status  (p2c_sel_status),
        .in_sel_slot    (p2c_sel_slot),
        .keep_map0      (keep_map0),
        .keep_map1      (keep_map1),
        .idle_timeout   (idle_timeout),
        .close_timeout  (close_timeout),
        .view_way_data  (view_way_data),
        .view_way_hit   (view_way_hit),
        .view_way_corr  (view_way_corr),
        .view_way_lost  (view_way_lost),
        .view_way_stored (view_way_stored),
        .view_way_syndrome (view_way_syndrome),
        .view_key_eq    (view_key_eq),
        .view_bkt_a_eq  (view_bkt_a_eq),
        .view_bkt_b_eq  (view_bkt_b_eq),
        .view_stash     (view_stash),
        .view_inject_corr (view_inject_corr),
        .view_inject_lost (view_inject_lost),
        .view_inject_stored (view_inject_stored),
        .view_inject_syndrome (view_inject_syndrome),
        .wb_bkt_a       (wb_bkt_a),
        .wb_bkt_b       (wb_bkt_b),
        .wb_new         (wb_new),
        .wb_entry       (wb_entry),
        .wb_new_flow    (wb_new_flow),
        .wb_inv         (wb_inv),
        .wb_restamp     (wb_restamp),
        .wb_scrub       (wb_scrub),
        .wb_scrub_data  (wb_scrub_data),
        .wb_ecc_valid   (wb_ecc_valid),
        .wb_ecc_data    (wb_ecc_data),
        .wb_ecc_corr    (wb_ecc_corr),
        .dec_valid      (dec_valid),
        .dec_data       (dec_data),
        .ev_valid       (sel_ev_valid),
        .ev_data        (sel_ev_data),
        .pend_inc_valid (pend_inc_valid),
        .pend_inc_slot  (pend_inc_slot),
        .conn_inc_valid (conn_inc_valid),
        .conn_inc_slot  (conn_inc_slot),
        .conn_dec_valid (conn_dec_valid),
        .conn_dec_slot  (conn_dec_slot),
        .conn_scan_valid (conn_scan_valid),
        .conn_scan_slot (conn_scan_slot),
        .cnt_valid      (cnt_valid),
        .cnt_pool       (cnt_pool),
        .cnt_slot       (cnt_slot),
        .cnt_flags      (cnt_flags),
        .gcnt_inserted  (gcnt_inserted),
        .gcnt_aged      (gcnt_aged),
        .gcnt_closed    (gcnt_closed),
        .gcnt_reset     (gcnt_reset),
        .gcnt_evicted   (gcnt_evicted),
        .gcnt_ecc_lost  (gcnt_ecc_lost),
        .gcnt_purged    (gcnt_purged),
        .gcnt_scan      (gcnt_scan),
        .gcnt_sync_added (gcnt_sync_added),
        .gcnt_sync_removed (gcnt_sync_removed),
        .sync_active    (sync_active),
        .chg_valid      (chg_valid),
        .chg_mask       (chg_mask),
        .chg_bkt_a      (chg_bkt_a),
        .chg_bkt_b      (chg_bkt_b),
        .chg_stash      (chg_stash),
        .chg_state      (chg_state),
        .chg_walk       (chg_walk),
        .chg_walk_first (chg_walk_first),
        .chg_walk_last  (chg_walk_last),
        .chg_walk_gen   (chg_walk_gen),
        .sop_done       (sop_done),
        .sop_added      (sop_added),
        .sop_removed    (sop_removed),
        .ecc_lost_any   (ecc_lost_any)
    );

    // ------------------------------------------------------------------------
    // Telemetry
    // ------------------------------------------------------------------------
    stl_tel #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_tel (
        .clk              (clk),
        .rst              (rst),
        .s_tel_tvalid     (s_tel_tvalid),
        .s_tel_tready     (s_tel_tready),
        .s_tel_tdata      (s_tel_tdata),
        .init_done        (init_done),
        .tel_init_done    (tel_init_done),
        .cfg_valid        (cfg_valid),
        .cfg_kind         (cfg_kind),
        .cfg_copy         (cfg_copy),
        .cfg_addr         (cfg_addr),
        .cfg_data         (cfg_data),
        .tel_scale        (tel_scale),
        .stale_rate       (stale_rate),
        .tel_wr_valid     (tel_wr_valid),
        .tel_wr_ready     (tel_wr_ready),
        .tel_wr_kind      (tel_wr_kind),
        .tel_wr_slot      (tel_wr_slot),
        .tel_wr_load_en   (tel_wr_load_en),
        .tel_wr_load      (tel_wr_load),
        .tel_wr_ecn_en    (tel_wr_ecn_en),
        .tel_wr_ecn       (tel_wr_ecn),
        .tel_wr_fresh     (tel_wr_fresh),
        .tel_wr_retire    (tel_wr_retire),
        .tel_wr_pclear    (tel_wr_pclear),
        .cnt_tel_accept   (tel_cnt_accept),
        .cnt_tel_old      (tel_cnt_old),
        .cnt_tel_unmapped (tel_cnt_unmapped),
        .cnt_tel_kind     (tel_cnt_kind)
    );

    // ------------------------------------------------------------------------
    // Load banks and member state
    // ------------------------------------------------------------------------
    stl_load #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W)
    ) u_load (
        .clk              (clk),
        .rst              (rst),
        .load_init_done   (load_init_done),
        .cfg_valid        (cfg_valid),
        .cfg_kind         (cfg_kind),
        .cfg_copy         (cfg_copy),
        .cfg_addr         (cfg_addr),
        .cfg_data         (cfg_data),
        .tree_pend_shift  (tree_pend_shift),
        .list_rd_en       (list_rd_en),
        .list_rd_copy     (list_rd_copy),
        .list_rd_row      (list_rd_row),
        .list_rd_data     (list_rd_data),
        .state_rd_en      (state_rd_en),
        .state_rd_copy    (state_rd_copy),
        .state_rd_row     (state_rd_row),
        .state_rd_load    (state_rd_load),
        .state_rd_ecn     (state_rd_ecn),
        .state_rd_pend    (state_rd_pend),
        .state_rd_weight  (state_rd_weight),
        .up_map0          (up_map0),
        .up_map1          (up_map1),
        .keep_map0        (keep_map0),
        .keep_map1        (keep_map1),
        .stale_map        (stale_map),
        .full_map0        (full_map0),
        .full_map1        (full_map1),
        .pend_inc_valid   (pend_inc_valid),
        .pend_inc_slot    (pend_inc_slot),
        .tel_wr_valid     (tel_wr_valid),
        .tel_wr_ready     (tel_wr_ready),
        .tel_wr_kind      (tel_wr_kind),
        .tel_wr_slot      (tel_wr_slot),
        .tel_wr_load_en   (tel_wr_load_en),
        .tel_wr_load      (tel_wr_load),
        .tel_wr_ecn_en    (tel_wr_ecn_en),
        .tel_wr_ecn       (tel_wr_ecn),
        .tel_wr_fresh     (tel_wr_fresh),
        .tel_wr_retire    (tel_wr_retire),
        .tel_wr_pclear    (tel_wr_pclear),
        .tree_upd_valid   (tree_upd_valid),
        .tree_upd_slot    (tree_upd_slot),
        .tree_upd_pool    (tree_upd_pool),
        .tree_upd_root_en (tree_upd_root_en),
        .tree_upd_level   (tree_upd_level),
        .tree_upd_value   (tree_upd_value)
    );

    // ------------------------------------------------------------------------
    // Connection counts and slow-start
    // ------------------------------------------------------------------------
    generate
        if (HAS_FTAB != 0) begin : g_conn
            stl_conn #(
                .SLOT_W (SLOT_W),
                .POOL_W (POOL_W)
            ) u_conn (
                .clk            (clk),
                .rst            (rst),
                .conn_init_done (conn_init_done),
                .cfg_valid      (cfg_valid),
                .cfg_kind       (cfg_kind),
                .cfg_copy       (cfg_copy),
                .cfg_addr       (cfg_addr),
                .cfg_data       (cfg_data),
                .ramp_period    (ramp_period),
                .ramp_restart   (ramp_restart),
                .ramp_time      (ramp_time),
                .inc_valid      (conn_inc_valid),
                .inc_slot       (conn_inc_slot),
                .dec_valid      (conn_dec_valid),
                .dec_slot       (conn_dec_slot),
                .scan_valid     (conn_scan_valid),
                .scan_slot      (conn_scan_slot),
                .full_map0      (full_map0),
                .full_map1      (full_map1),
                .full_chg_valid (full_chg_valid),
                .full_chg_slot  (full_chg_slot),
                .full_chg_old0  (full_chg_old0),
                .full_chg_old1  (full_chg_old1),
                .win_rd_valid   (win_rd_valid),
                .win_rd_slot    (win_rd_slot),
                .win_rd_done    (win_rd_done),
                .win_count      (win_count),
                .win_limit0     (win_limit0),
                .win_limit1     (win_limit1),
                .win_stage      (win_stage),
                .win_ramping    (win_ramping),
                .win_armed      (win_armed),
                .win_ramp       (win_ramp),
                .win_full0      (win_full0),
                .win_full1      (win_full1)
            );
        end else begin : g_no_conn
            assign conn_init_done = 1'b1;
            assign ramp_time      = 16'd0;
            assign full_map0      = {N_SLOTS{1'b0}};
            assign full_map1      = {N_SLOTS{1'b0}};
            assign full_chg_valid = 4'd0;
            assign full_chg_slot  = {(4 * SLOT_W){1'b0}};
            assign full_chg_old0  = 4'd0;
            assign full_chg_old1  = 4'd0;
            assign win_rd_done    = 1'b0;
            assign win_count      = {`STL_CONN_CNT_W{1'b0}};
            assign win_limit0     = {`STL_CONN_LIM_W{1'b0}};
            assign win_limit1     = {`STL_CONN_LIM_W{1'b0}};
            assign win_stage      = {`STL_CONN_STAGE_W{1'b0}};
            assign win_ramping    = 1'b0;
            assign win_armed      = 1'b0;
            assign win_ramp       = 3'd0;
            assign win_full0      = 1'b0;
            assign win_full1      = 1'b0;

            wire unused_conn = &{1'b0, ramp_period, ramp_restart, win_rd_valid, win_rd_slot,
                                 conn_inc_valid, conn_inc_slot, conn_dec_valid, conn_dec_slot,
                                 conn_scan_valid, conn_scan_slot};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Winner tree
    // ------------------------------------------------------------------------
    generate
        if (HAS_TREE != 0) begin : g_tree
            stl_ttree #(
                .SLOT_W (SLOT_W),
                .POOL_W (POOL_W)
            ) u_ttree (
                .clk             (clk),
                .rst             (rst),
                .ttree_init_done (ttree_init_done),
                .upd_valid       (tree_upd_valid),
                .upd_slot        (tree_upd_slot),
                .upd_pool        (tree_upd_pool),
                .upd_root_en     (tree_upd_root_en),
                .upd_level       (tree_upd_level),
                .upd_value       (tree_upd_value),
                .root_pool       (root_pool),
                .root_value      (root_value)
            );
        end else begin : g_no_tree
            assign ttree_init_done = 1'b1;
            assign root_value      = {`STL_CLASS_OUT, {`STL_LOAD_W{1'b1}}, {`STL_SLOT_MAX_W{1'b0}}};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Output streams and counters
    // ------------------------------------------------------------------------
    stl_out #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_out (
        .clk               (clk),
        .rst               (rst),
        .out_init_done     (out_init_done),
        .m_decision_tvalid (m_decision_tvalid),
        .m_decision_tready (m_decision_tready),
        .m_decision_tdata  (m_decision_tdata),
        .m_event_tvalid    (m_event_tvalid),
        .m_event_tready    (m_event_tready),
        .m_event_tdata     (m_event_tdata),
        .lookup_accept     (lookup_accept),
        .credit_ok         (credit_ok),
        .dec_valid         (dec_valid),
        .dec_data          (dec_data),
        .ev0_valid         (ftab_ev_valid),
        .ev0_data          (ftab_ev_data),
        .ev1_valid         (sel_ev_valid),
        .ev1_data          (sel_ev_data),
        .ev2_valid         (sync_ev_valid),
        .ev2_ready         (sync_ev_ready),
        .ev2_data          (sync_ev_data),
        .ev2_lost          (sync_ev_lost),
        .event_mask        (event_mask),
        .cnt_valid         (cnt_valid),
        .cnt_pool          (cnt_pool),
        .cnt_slot          (cnt_slot),
        .cnt_flags         (cnt_flags),
        .gcnt_inserted     (gcnt_inserted),
        .gcnt_aged         (gcnt_aged),
        .gcnt_closed       (gcnt_closed),
        .gcnt_reset        (gcnt_reset),
        .gcnt_evicted      (gcnt_evicted),
        .gcnt_ecc_lost     (gcnt_ecc_lost),
        .gcnt_purged       (gcnt_purged),
        .gcnt_sync_added   (gcnt_sync_added),
        .gcnt_sync_removed (gcnt_sync_removed),
        .gcnt_scan         (gcnt_scan),
        .ecc_corr_count    (ftab_ecc_corr_count),
        .tel_cnt_accept    (tel_cnt_accept),
        .tel_cnt_old       (tel_cnt_old),
        .tel_cnt_unmapped  (tel_cnt_unmapped),
        .tel_cnt_kind      (tel_cnt_kind),
        .gcnt_flat         (gcnt_flat),
        .tel_kind_count    (tel_kind_count),
        .cnt_rd_valid      (cnt_rd_valid),
        .cnt_rd_group      (cnt_rd_group),
        .cnt_rd_index      (cnt_rd_index),
        .cnt_rd_done       (cnt_rd_done),
        .cnt_rd_data       (cnt_rd_data),
        .snap_req          (snap_req),
        .snap_done         (snap_done)
    );

    // ------------------------------------------------------------------------
    // State sync unit
    // ------------------------------------------------------------------------
    // Without the flow table the unit only discards and counts records, so
    // the pipeline side is held idle.
    localparam FTAB = (HAS_FTAB != 0);

    stl_sync #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_ECC    (HAS_ECC),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W),
        .BKT_W      (BKT_W)
    ) u_sync (
        .clk                (clk),
        .rst                (rst),
        .init_done          (init_done),
        .m_sync_tvalid      (m_sync_tvalid),
        .m_sync_tready      (m_sync_tready),
        .m_sync_tdata       (m_sync_tdata),
        .s_sync_tvalid      (s_sync_tvalid),
        .s_sync_tready      (s_sync_tready),
        .s_sync_tdata       (s_sync_tdata),
        .role_wr_valid      (role_wr_valid),
        .role_wr_data       (role_wr_data),
        .walk_req           (walk_req),
        .sync_hb            (sync_hb),
        .sync_status_period (sync_status_period),
        .sync_timeout       (sync_timeout),
        .sync_status        (sync_status),
        .sync_seq           (sync_seq),
        .sync_peer          (sync_peer),
        .scnt_flat          (scnt_flat),
        .chg_valid          (chg_valid && FTAB),
        .chg_mask           (chg_mask & {`STL_SQ_LANES{FTAB}}),
        .chg_bkt_a          (chg_bkt_a & {BKT_W{FTAB}}),
        .chg_bkt_b          (chg_bkt_b & {BKT_W{FTAB}}),
        .chg_stash          (chg_stash & {`STL_STASH_W{FTAB}}),
        .chg_state          (chg_state & {(`STL_SQ_LANES*`STL_SF_W){FTAB}}),
        .chg_walk           (chg_walk && FTAB),
        .chg_walk_first     (chg_walk_first && FTAB),
        .chg_walk_last      (chg_walk_last && FTAB),
        .chg_walk_gen       (chg_walk_gen & {8{FTAB}}),
        .sop_valid          (sop_valid),
        .sop_ready          (sop_ready && FTAB),
        .sop_data           (sop_data),
        .sop_done           (sop_done && FTAB),
        .sop_added          (sop_added && FTAB),
        .sop_removed        (sop_removed && FTAB),
        .ecc_lost           (ecc_lost_any && FTAB),
        .lookup_hold        (lookup_hold),
        .sync_active        (sync_active),
        .walk_start         (walk_start),
        .walk_gen           (walk_gen),
        .walk_abort         (walk_abort),
        .walk_room          (walk_room),
        .walk_slot_room     (walk_slot_room),
        .scan_mode          (scan_mode),
        .walk_running       (walk_running),
        .restamp_running    (restamp_running),
        .scan_grant         (scan_grant),
        .ev_valid           (sync_ev_valid),
        .ev_ready           (sync_ev_ready),
        .ev_data            (sync_ev_data),
        .ev_lost            (sync_ev_lost)
    );

endmodule
