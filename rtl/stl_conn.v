// ============================================================================
// stl_conn.v : live flow counts, connection limits and slow-start
// ============================================================================
`include "stl_defs.vh"

// Live counts use a live-value table: each update port writes a bank of
// its own, every bank has a copy per reader, and a two-bit source map names
// the bank that holds a slot's count, or none after a clear. Counts kept per
// source would need the same twelve copies, a fourth total for the clears
// and a three-operand add. A row holds the pair {2k + 1, 2k}, so the shared
// lane reads a walker pair in an even clock and serves configuration words
// and the window in odd clocks.
//
// A change of time t takes effect at edge t + 4: an update presented at edge
// t, a configuration word taken at edge t, a walker visit in the clock after
// edge t. A lane reads its rows at edge t + 1 and adds the later changes of
// its slot, so lanes of one slot agree and a later lane never writes an
// older value. The walker visits slot 2k in an even clock and 2k + 1 in the
// next, and its stage and full bits take effect at the fourth edge after the
// edge that starts the visit (W = 4).
//
// The count and limit widths are parameters only so that the proof can run
// with short fields. The block uses the full widths in every build.
module stl_conn #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W,
    parameter CNT_W  = `STL_CONN_CNT_W,
    parameter LIM_W  = `STL_CONN_LIM_W
) (
    input  wire                            clk,
    input  wire                            rst,
    output wire                            conn_init_done,

    // Configuration bus
    input  wire                            cfg_valid,
    input  wire [`STL_CFG_KIND_W-1:0]      cfg_kind,
    input  wire                            cfg_copy,
    input  wire [`STL_CFG_ADDR_W-1:0]      cfg_addr,
    input  wire [`STL_CFG_DATA_W-1:0]      cfg_data,

    // Ramp time
    input  wire [31:0]                     ramp_period,
    input  wire                            ramp_restart,
    output wire [15:0]                     ramp_time,

    // Count updates from the selector
    input  wire                            inc_valid,
    input  wire [SLOT_W-1:0]               inc_slot,
    input  wire                            dec_valid,
    input  wire [SLOT_W-1:0]               dec_slot,
    input  wire                            scan_valid,
    input  wire [SLOT_W-1:0]               scan_slot,

    // Full maps and their changes of the last edge
    output wire [(1<<SLOT_W)-1:0]          full_map0,
    output wire [(1<<SLOT_W)-1:0]          full_map1,
    output wire [3:0]                      full_chg_valid,
    output wire [4*SLOT_W-1:0]             full_chg_slot,
    output wire [3:0]                      full_chg_old0,
    output wire [3:0]                      full_chg_old1,

    // Register window
    input  wire                            win_rd_valid,
    input  wire [SLOT_W-1:0]               win_rd_slot,
    output reg                             win_rd_done,
    output reg  [CNT_W-1:0]                win_count,
    output reg  [LIM_W-1:0]                win_limit0,
    output reg  [LIM_W-1:0]                win_limit1,
    output reg  [`STL_CONN_STAGE_W-1:0]    win_stage,
    output reg                             win_ramping,
    output reg                             win_armed,
    output reg  [2:0]                      win_ramp,
    output reg                             win_full0,
    output reg                             win_full1
);

    localparam ROW_W    = SLOT_W - 1;
    localparam ST_W     = `STL_CONN_STAGE_W;
    localparam RR_W     = `STL_CONN_RR_W;
    localparam COUNT_RW = 2 * CNT_W;
    localparam LIMIT_RW = 4 * LIM_W;
    localparam RAMP_RW  = 2 * RR_W;
    localparam EVENTS   = `STL_CONN_EVENTS;
    localparam LAND     = `STL_CONN_LAND;

    wire unused_pool = &{1'b0, POOL_W[0]};

    // ========================================================================
    // Initialization sweep
    // ========================================================================
    reg [ROW_W-1:0] init_row_reg;
    reg             init_active_reg;
    reg             init_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_row_reg    <= {ROW_W{1'b0}};
            init_active_reg <= 1'b1;
            init_done_reg   <= 1'b0;
        end else if (init_active_reg) begin
            init_row_reg <= init_row_reg + 1'b1;
            if (&init_row_reg) begin
                init_active_reg <= 1'b0;
                init_done_reg   <= 1'b1;
            end
        end
    end

    assign conn_init_done = init_done_reg;

    // ========================================================================
    // Ramp time
    // ========================================================================
    // The restart strobe comes one clock after the write response rises, as
    // for the flowlet tick.
    stl_tick #(
        .TICK_W (16)
    ) u_ramp_tick (
        .clk     (clk),
        .rst     (rst),
        .period  (ramp_period),
        .restart (ramp_restart),
        .tick    (ramp_time)
    );

    // ========================================================================
    // Update history
    // ========================================================================
    // Entry j holds the updates of time X - j in the clock after edge X,
    // ports in the order increment, decrement, scan.
    reg  [2:0]          hist_valid_reg [1:3];
    reg  [3*SLOT_W-1:0] hist_slot_reg  [1:3];

    wire [2:0]          upd_valid = {scan_valid, dec_valid, inc_valid} & {3{init_done_reg}};
    wire [3*SLOT_W-1:0] upd_slot  = {scan_slot, dec_slot, inc_slot};
    wire [11:0]          hist_valid = {hist_valid_reg[3], hist_valid_reg[2], hist_valid_reg[1], upd_valid};
    wire [12*SLOT_W-1:0] hist_slot  = {hist_slot_reg[3], hist_slot_reg[2], hist_slot_reg[1], upd_slot};

    integer h;

    always @(posedge clk) begin
        if (rst) begin
            for (h = 1; h <= 3; h = h + 1) begin
                hist_valid_reg[h] <= 3'd0;
            end
        end else begin
            hist_valid_reg[1] <= upd_valid;
            hist_valid_reg[2] <= hist_valid_reg[1];
            hist_valid_reg[3] <= hist_valid_reg[2];
        end
    end

    always @(posedge clk) begin
        hist_slot_reg[1] <= upd_slot;
        hist_slot_reg[2] <= hist_slot_reg[1];
        hist_slot_reg[3] <= hist_slot_reg[2];
    end

    // ========================================================================
    // Store
    // ========================================================================
    wire [2:0]                    lane_bank_wr_en;
    wire [3*ROW_W-1:0]            lane_bank_wr_row;
    wire [3*COUNT_RW-1:0]         lane_bank_wr_data;
    wire [2:0]                    bank_wr_en   = init_active_reg ? 3'b111 : lane_bank_wr_en;
    wire [3*ROW_W-1:0]            bank_wr_row  = init_active_reg ? {3{init_row_reg}} : lane_bank_wr_row;
    wire [3*COUNT_RW-1:0]         bank_wr_data = init_active_reg ? {(3 * COUNT_RW){1'b0}} :
                                                                   lane_bank_wr_data;
    reg  [3:0]                    bank_rd_en;
    reg  [4*ROW_W-1:0]            bank_rd_row;
    wire [12*COUNT_RW-1:0]        bank_rd_data;

    wire                          cfg_limit_wr_en;
    wire [LIMIT_RW-1:0]           cfg_limit_wr_data;
    wire                          cfg_ramp_wr_en;
    wire [RAMP_RW-1:0]            cfg_ramp_wr_data;
    wire [ROW_W-1:0]              cf_row;
    wire                          limit_wr_en   = init_active_reg || cfg_limit_wr_en;
    wire [ROW_W-1:0]              limit_wr_row  = init_active_reg ? init_row_reg : cf_row;
    wire [LIMIT_RW-1:0]           limit_wr_data = init_active_reg ? {LIMIT_RW{1'b0}} : cfg_limit_wr_data;
    wire                          ramp_wr_en    = init_active_reg || cfg_ramp_wr_en;
    wire [ROW_W-1:0]              ramp_wr_row   = init_active_reg ? init_row_reg : cf_row;
    wire [RAMP_RW-1:0]            ramp_wr_data  = init_active_reg ? {RAMP_RW{1'b0}} : cfg_ramp_wr_data;
    reg  [4:0]                    limit_rd_en;
    reg  [5*ROW_W-1:0]            limit_rd_row;
    wire [5*LIMIT_RW-1:0]         limit_rd_data;
    reg  [1:0]                    ramp_rd_en;
    reg  [2*ROW_W-1:0]            ramp_rd_row;
    wire [2*RAMP_RW-1:0]          ramp_rd_data;

    stl_conn_store #(
        .SLOT_W (SLOT_W),
        .CNT_W  (CNT_W),
        .LIM_W  (LIM_W)
    ) u_store (
        .clk           (clk),
        .bank_wr_en    (bank_wr_en),
        .bank_wr_row   (bank_wr_row),
        .bank_wr_data  (bank_wr_data),
        .bank_rd_en    (bank_rd_en),
        .bank_rd_row   (bank_rd_row),
        .bank_rd_data  (bank_rd_data),
        .limit_wr_en   (limit_wr_en),
        .limit_wr_row  (limit_wr_row),
        .limit_wr_data (limit_wr_data),
        .limit_rd_en   (limit_rd_en),
        .limit_rd_row  (limit_rd_row),
        .limit_rd_data (limit_rd_data),
        .ramp_wr_en    (ramp_wr_en),
        .ramp_wr_row   (ramp_wr_row),
        .ramp_wr_data  (ramp_wr_data),
        .ramp_rd_en    (ramp_rd_en),
        .ramp_rd_row   (ramp_rd_row),
        .ramp_rd_data  (ramp_rd_data)
    );

    // Observed by the power test
    // verilator lint_off UNUSEDSIGNAL
    wire count_write_any = |bank_wr_en;
    // verilator lint_on UNUSEDSIGNAL

    // ========================================================================
    // Configuration stage
    // ========================================================================
    wire                           cfg_rd_en;
    wire [ROW_W-1:0]               cfg_rd_row;
    wire                           cf_recompute;
    wire [EVENTS-1:0]              ev_add;
    wire [EVENTS-1:0]              ev_start;
    wire [EVENTS*SLOT_W-1:0]       ev_slot;
    wire [LAND-1:0]                ev_clear;
    wire                           land_copy_full;
    wire                           land_copy;
    wire [LAND-1:0]                ev_armed;
    wire [3*16-1:0]                ev_stamp;

    stl_conn_cfg #(
        .SLOT_W (SLOT_W),
        .LIM_W  (LIM_W)
    ) u_cfg (
        .clk           (clk),
        .rst           (rst),
        .init_done     (init_done_reg),
        .cfg_valid     (cfg_valid),
        .cfg_kind      (cfg_kind),
        .cfg_copy      (cfg_copy),
        .cfg_addr      (cfg_addr),
        .cfg_data      (cfg_data),
        .ramp_period   (ramp_period),
        .ramp_time     (ramp_time),
        .rd_en         (cfg_rd_en),
        .rd_row        (cfg_rd_row),
        .limit_row     (limit_rd_data[4*LIMIT_RW +: LIMIT_RW]),
        .ramp_row      (ramp_rd_data[1*RAMP_RW +: RAMP_RW]),
        .wr_row        (cf_row),
        .limit_wr_en   (cfg_limit_wr_en),
        .limit_wr_data (cfg_limit_wr_data),
        .ramp_wr_en    (cfg_ramp_wr_en),
        .ramp_wr_data  (cfg_ramp_wr_data),
        .recompute     (cf_recompute),
        .ev_add        (ev_add),
        .ev_start      (ev_start),
        .ev_slot       (ev_slot),
        .ev_clear      (ev_clear),
        .land_copy_full (land_copy_full),
        .land_copy     (land_copy),
        .ev_armed      (ev_armed),
        .ev_stamp      (ev_stamp)
    );

    wire unused_armed = &{1'b0, ev_armed[1:0]};

    // Map lookups
    wire [4*ST_W-1:0]   map_stage;
    wire [5*2-1:0]      map_source;
    wire [1:0]          pair_ramping;
    wire                window_ramping;
    wire [2:0]          lane_source_wr_en;
    wire [3*SLOT_W-1:0] lane_done_slot;

    // Event entry that lands at the next edge
    wire [SLOT_W-1:0] land_slot = ev_slot[3*SLOT_W +: SLOT_W];
    wire [SLOT_W-1:0] word_slot = ev_slot[0 +: SLOT_W];

    // ========================================================================
    // Walker
    // ========================================================================
    wire              walk_even;
    wire [ROW_W-1:0]  walk_row;
    wire [ROW_W-1:0]  walk_next_row;
    wire              pre_read;
    wire              walk_read;
    wire              act_e;
    wire [SLOT_W-1:0] visit_e_slot;
    wire [ST_W-1:0]   even_stage;
    wire              act_o;
    wire [SLOT_W-1:0] wk1_odd_slot;
    wire [ST_W-1:0]   odd_stage;
    wire              wv2_valid;
    wire [SLOT_W-1:0] wv2_slot;
    wire [ST_W-1:0]   wv2_stage;
    wire              wv3_valid_reg;
    wire [SLOT_W-1:0] wv3_slot_reg;
    wire [ST_W-1:0]   wv3_stage_reg;

    stl_conn_walk #(
        .SLOT_W (SLOT_W)
    ) u_walk (
        .clk           (clk),
        .rst           (rst),
        .init_done     (init_done_reg),
        .ramp_period   (ramp_period),
        .ramp_time     (ramp_time),
        .walk_even     (walk_even),
        .walk_row      (walk_row),
        .walk_next_row (walk_next_row),
        .next_ramping  (pair_ramping),
        .pre_read      (pre_read),
        .ramp_row      (ramp_rd_data[0 +: RAMP_RW]),
        .walk_read     (walk_read),
        .ev_add        (ev_add),
        .ev_start      (ev_start),
        .ev_slot       (ev_slot),
        .ev_stamp      (ev_stamp),
        .act_e         (act_e),
        .visit_e_slot  (visit_e_slot),
        .even_stage    (even_stage),
        .act_o         (act_o),
        .odd_slot      (wk1_odd_slot),
        .odd_stage     (odd_stage),
        .wv2_valid     (wv2_valid),
        .wv2_slot      (wv2_slot),
        .wv2_stage     (wv2_stage),
        .wv3_valid_reg (wv3_valid_reg),
        .wv3_slot_reg  (wv3_slot_reg),
        .wv3_stage_reg (wv3_stage_reg)
    );

    // ========================================================================
    // Shared lane requests
    // ========================================================================
    // Recomputes come at most one a clock from the configuration stage and
    // are served in odd clocks ahead of the window. MEMBER_ADD words are
    // many clocks apart, so two entries never fill.
    reg [1:0]        rq_valid_reg;
    reg [SLOT_W-1:0] rq_slot_reg [0:1];
    reg              win_pend_reg;
    reg [SLOT_W-1:0] win_slot_reg;

    wire              walk_odd = !walk_even;
    wire              rq_push  = cf_recompute;
    wire              rq_take  = walk_odd && (rq_valid_reg[0] || rq_push);
    wire [SLOT_W-1:0] rq_head  = rq_valid_reg[0] ? rq_slot_reg[0] : word_slot;
    wire              win_take = walk_odd && !rq_take && win_pend_reg && init_done_reg;
    wire              so_valid = rq_take || win_take;
    wire [SLOT_W-1:0] so_slot  = rq_take ? rq_head : win_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            rq_valid_reg <= 2'b00;
            win_pend_reg <= 1'b0;
        end else begin
            if (rq_take && rq_valid_reg[0]) begin
                rq_valid_reg[0] <= rq_valid_reg[1] || rq_push;
                rq_valid_reg[1] <= rq_valid_reg[1] && rq_push;
            end else if (rq_push && !rq_take) begin
                if (!rq_valid_reg[0]) begin
                    rq_valid_reg[0] <= 1'b1;
                end else begin
                    rq_valid_reg[1] <= 1'b1;
                end
            end
            if (win_rd_valid) begin
                win_pend_reg <= 1'b1;
            end else if (win_take) begin
                win_pend_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rq_take && rq_valid_reg[0]) begin
            rq_slot_reg[0] <= rq_valid_reg[1] ? rq_slot_reg[1] : word_slot;
            rq_slot_reg[1] <= word_slot;
        end else if (rq_push && !rq_take) begin
            if (!rq_valid_reg[0]) begin
                rq_slot_reg[0] <= word_slot;
            end else begin
                rq_slot_reg[1] <= word_slot;
            end
        end
        if (win_rd_valid) begin
            win_slot_reg <= win_rd_slot;
        end
    end

    // ========================================================================
    // Reads
    // ========================================================================
    wire [ROW_W-1:0] so_row     = so_slot[SLOT_W-1:1];
    wire [ROW_W-1:0] shared_row = walk_even ? walk_row : so_row;

    integer r;

    always @(*) begin
        for (r = 0; r < 3; r = r + 1) begin
            bank_rd_en[r]                  = upd_valid[r];
            bank_rd_row[r*ROW_W +: ROW_W]  = upd_slot[r*SLOT_W+1 +: ROW_W];
            limit_rd_en[r]                 = upd_valid[r];
            limit_rd_row[r*ROW_W +: ROW_W] = upd_slot[r*SLOT_W+1 +: ROW_W];
        end
        bank_rd_en[3]                  = walk_read || so_valid;
        bank_rd_row[3*ROW_W +: ROW_W]  = shared_row;
        limit_rd_en[3]                 = walk_read || so_valid;
        limit_rd_row[3*ROW_W +: ROW_W] = shared_row;
        limit_rd_en[4]                 = cfg_rd_en;
        limit_rd_row[4*ROW_W +: ROW_W] = cfg_rd_row;
        ramp_rd_en[0]                  = pre_read || win_take;
        ramp_rd_row[0 +: ROW_W]        = walk_even ? walk_next_row : so_row;
        ramp_rd_en[1]                  = cfg_rd_en;
        ramp_rd_row[ROW_W +: ROW_W]    = cfg_rd_row;
    end

    // Sources of the shared row's pair
    wire [SLOT_W-1:0] shared_slot_e   = {shared_row, 1'b0};
    wire [SLOT_W-1:0] shared_slot_o   = {shared_row, 1'b1};
    wire [1:0]        shared_source_e = map_source[3*2 +: 2];
    wire [1:0]        shared_source_o = map_source[4*2 +: 2];

    // ========================================================================
    // Lanes
    // ========================================================================
    wire [2:0]          lane_done_valid;
    wire [3*CNT_W-1:0]  lane_done_count;
    wire [3*ST_W-1:0]   lane_done_stage;
    wire [3*LIM_W-1:0]  lane_done_limit0;
    wire [3*LIM_W-1:0]  lane_done_limit1;
    wire [2:0]          lane_done_full0;
    wire [2:0]          lane_done_full1;
    wire [3*SLOT_W-1:0] lane_stage_slot;

    genvar lane;
    generate
        for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
            wire [SLOT_W-1:0] slot       = upd_slot[lane*SLOT_W +: SLOT_W];
            wire [1:0]        source     = map_source[lane*2 +: 2];
            wire [ST_W-1:0]   stage      = map_stage[lane*ST_W +: ST_W];

            stl_conn_lane #(
                .SLOT_W   (SLOT_W),
                .CNT_W    (CNT_W),
                .LIM_W    (LIM_W),
                .OWN_BANK (lane),
                .WINDOW   (3)
            ) u_lane (
                .clk          (clk),
                .rst          (rst),
                .op_valid     (upd_valid[lane]),
                .op_slot      (slot),
                .op_source    (source),
                .upd_valid    (hist_valid[8:0]),
                .upd_slot     (hist_slot[9*SLOT_W-1:0]),
                .clear_valid  (ev_clear[2:0]),
                .clear_slot   (ev_slot[3*SLOT_W-1:0]),
                .count_row    (bank_rd_data[lane*3*COUNT_RW +: 3*COUNT_RW]),
                .limit_row    (limit_rd_data[lane*LIMIT_RW +: LIMIT_RW]),
                .stage_slot   (lane_stage_slot[lane*SLOT_W +: SLOT_W]),
                .stage        (stage),
                .done_valid   (lane_done_valid[lane]),
                .done_slot    (lane_done_slot[lane*SLOT_W +: SLOT_W]),
                .done_count   (lane_done_count[lane*CNT_W +: CNT_W]),
                .done_stage   (lane_done_stage[lane*ST_W +: ST_W]),
                .done_limit0  (lane_done_limit0[lane*LIM_W +: LIM_W]),
                .done_limit1  (lane_done_limit1[lane*LIM_W +: LIM_W]),
                .done_full0   (lane_done_full0[lane]),
                .done_full1   (lane_done_full1[lane]),
                .bank_wr_en   (lane_bank_wr_en[lane]),
                .bank_wr_row  (lane_bank_wr_row[lane*ROW_W +: ROW_W]),
                .bank_wr_data (lane_bank_wr_data[lane*COUNT_RW +: COUNT_RW]),
                .source_wr_en (lane_source_wr_en[lane])
            );
        end
    endgenerate

    wire unused_lanes = &{1'b0, lane_done_count, lane_done_stage, lane_done_limit0, lane_done_limit1};

    // ------------------------------------------------------------------------
    // Walker lanes
    // ------------------------------------------------------------------------
    wire              walk_done;
    wire [SLOT_W-1:0] walk_slot;
    wire              walk_full0;
    wire              walk_full1;

    stl_conn_pair #(
        .SLOT_W (SLOT_W),
        .CNT_W  (CNT_W),
        .LIM_W  (LIM_W)
    ) u_pair (
        .clk           (clk),
        .rst           (rst),
        .act_e         (act_e),
        .visit_e_slot  (visit_e_slot),
        .source_e      (shared_source_e),
        .even_stage    (even_stage),
        .act_o         (act_o),
        .odd_slot      (wk1_odd_slot),
        .source_o      (shared_source_o),
        .odd_stage     (odd_stage),
        .hist_valid    (hist_valid),
        .hist_slot     (hist_slot),
        .ev_clear      (ev_clear[3:0]),
        .ev_slot       (ev_slot[4*SLOT_W-1:0]),
        .count_row     (bank_rd_data[3*3*COUNT_RW +: 3*COUNT_RW]),
        .limit_row     (limit_rd_data[3*LIMIT_RW +: LIMIT_RW]),
        .limit_wr_en   (limit_wr_en),
        .limit_wr_row  (limit_wr_row),
        .limit_wr_data (limit_wr_data),
        .walk_done     (walk_done),
        .walk_slot     (walk_slot),
        .walk_full0    (walk_full0),
        .walk_full1    (walk_full1)
    );

    // Observed by the power test: the walker reads or writes in this clock
    // verilator lint_off UNUSEDSIGNAL
    wire walker_active = pre_read || walk_read || walk_done;
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Configuration and window lane
    // ------------------------------------------------------------------------
    wire                so_done;
    wire [SLOT_W-1:0]   so_done_slot;
    wire [CNT_W-1:0]    so_count;
    wire [ST_W-1:0]     so_stage;
    wire [LIM_W-1:0]    so_limit0;
    wire [LIM_W-1:0]    so_limit1;
    wire                so_full0;
    wire                so_full1;
    wire [SLOT_W-1:0]   so_stage_slot;
    wire                so_unused_wr;
    wire [ROW_W-1:0]    so_unused_row;
    wire [COUNT_RW-1:0] so_unused_data;
    wire                so_unused_source;

    wire [ST_W-1:0] so_stage_in = map_stage[3*ST_W +: ST_W];

    stl_conn_lane #(
        .SLOT_W   (SLOT_W),
        .CNT_W    (CNT_W),
        .LIM_W    (LIM_W),
        .OWN_BANK (3),
        .WINDOW   (3)
    ) u_shared (
        .clk          (clk),
        .rst          (rst),
        .op_valid     (so_valid),
        .op_slot      (so_slot),
        .op_source    (so_slot[0] ? shared_source_o : shared_source_e),
        .upd_valid    (hist_valid[8:0]),
        .upd_slot     (hist_slot[9*SLOT_W-1:0]),
        .clear_valid  (ev_clear[2:0]),
        .clear_slot   (ev_slot[3*SLOT_W-1:0]),
        .count_row    (bank_rd_data[3*3*COUNT_RW +: 3*COUNT_RW]),
        .limit_row    (limit_rd_data[3*LIMIT_RW +: LIMIT_RW]),
        .stage_slot   (so_stage_slot),
        .stage        (so_stage_in),
        .done_valid   (so_done),
        .done_slot    (so_done_slot),
        .done_count   (so_count),
        .done_stage   (so_stage),
        .done_limit0  (so_limit0),
        .done_limit1  (so_limit1),
        .done_full0   (so_full0),
        .done_full1   (so_full1),
        .bank_wr_en   (so_unused_wr),
        .bank_wr_row  (so_unused_row),
        .bank_wr_data (so_unused_data),
        .source_wr_en (so_unused_source)
    );

    wire unused_shared = &{1'b0, so_unused_wr, so_unused_row, so_unused_data, so_unused_source};

    // Window operations follow the lane with their ramp record and flag
    wire win_ramping_now = window_ramping;

    reg [3:1]        sw_window_reg;
    reg              sw_armed_reg;
    reg [2:0]        sw_ramp_reg;
    reg              sw_ramping_reg;

    always @(posedge clk) begin
        if (rst) begin
            sw_window_reg <= 3'd0;
        end else begin
            sw_window_reg <= {sw_window_reg[2:1], win_take};
        end
    end

    always @(posedge clk) begin
        if (sw_window_reg[1]) begin
            sw_armed_reg <= win_slot_reg[0] ? ramp_rd_data[RR_W + `STL_CONN_RR_ARMED] :
                                              ramp_rd_data[`STL_CONN_RR_ARMED];
            sw_ramp_reg  <= win_slot_reg[0] ? ramp_rd_data[RR_W+16 +: 3] : ramp_rd_data[16 +: 3];
        end
        if (sw_window_reg[2]) begin
            sw_ramping_reg <= win_ramping_now;
        end
    end

    wire so_recompute = so_done && !sw_window_reg[3];

    // ========================================================================
    // Slot maps
    // ========================================================================
    stl_conn_maps #(
        .SLOT_W (SLOT_W)
    ) u_maps (
        .clk            (clk),
        .rst            (rst),
        .full_wr_valid  ({so_recompute, walk_done, lane_done_valid}),
        .full_wr_slot   ({so_done_slot, walk_slot, lane_done_slot}),
        .full_wr_val0   ({so_full0, walk_full0, lane_done_full0}),
        .full_wr_val1   ({so_full1, walk_full1, lane_done_full1}),
        .source_wr_en   (lane_source_wr_en),
        .source_wr_slot (lane_done_slot),
        .land_slot      (land_slot),
        .land_add       (ev_add[3]),
        .land_start     (ev_start[3]),
        .land_clear     (ev_clear[3]),
        .land_armed     (ev_armed[3]),
        .land_copy_full (land_copy_full),
        .land_copy      (land_copy),
        .next_slot      (ev_slot[2*SLOT_W +: SLOT_W]),
        .next_add       (ev_add[2]),
        .next_start     (ev_start[2]),
        .next_armed     (ev_armed[2]),
        .wv2_valid      (wv2_valid),
        .wv2_slot       (wv2_slot),
        .wv2_stage      (wv2_stage),
        .wv3_valid_reg  (wv3_valid_reg),
        .wv3_slot_reg   (wv3_slot_reg),
        .wv3_stage_reg  (wv3_stage_reg),
        .stage_slot     ({so_stage_slot, lane_stage_slot}),
        .stage          (map_stage),
        .source_slot    ({shared_slot_o, shared_slot_e, upd_slot}),
        .source         (map_source),
        .pair_row       (walk_next_row),
        .pair_ramping   (pair_ramping),
        .window_slot    (win_slot_reg),
        .window_ramping (window_ramping),
        .full_map0      (full_map0),
        .full_map1      (full_map1),
        .full_chg_valid (full_chg_valid),
        .full_chg_slot  (full_chg_slot),
        .full_chg_old0  (full_chg_old0),
        .full_chg_old1  (full_chg_old1)
    );

    // ========================================================================
    // Window
    // ========================================================================
    always @(posedge clk) begin
        if (rst) begin
            win_rd_done <= 1'b0;
        end else begin
            win_rd_done <= so_done && sw_window_reg[3];
        end
    end

    always @(posedge clk) begin
        if (so_done && sw_window_reg[3]) begin
            win_count   <= so_count;
            win_limit0  <= so_limit0;
            win_limit1  <= so_limit1;
            win_stage   <= so_stage;
            win_ramping <= sw_ramping_reg;
            win_armed   <= sw_armed_reg;
            win_ramp    <= sw_ramp_reg;
            win_full0   <= so_full0;
            win_full1   <= so_full1;
        end
    end

endmodule
