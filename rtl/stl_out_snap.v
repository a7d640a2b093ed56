// ============================================================================
// stl_out_snap.v : per-slot and per-pool snapshot counters
// ============================================================================
`include "stl_defs.vh"

module stl_out_snap #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  wire                  clk,
    input  wire                  rst,
    output wire                  snap_init_done,

    input  wire                  cnt_valid,
    input  wire [POOL_W-1:0]     cnt_pool,
    input  wire [SLOT_W-1:0]     cnt_slot,
    input  wire [`STL_CF_W-1:0]  cnt_flags,

    input  wire                  snap_req,
    output wire                  snap_done,

    input  wire                  cnt_rd_valid,
    input  wire [3:0]            cnt_rd_group,
    input  wire [11:0]           cnt_rd_index,
    output wire                  cnt_rd_done,
    output wire [`STL_CNT_W-1:0] cnt_rd_data
);

    localparam CNT_W       = `STL_CNT_W;
    localparam SLOT_FIELDS = 2;
    localparam POOL_FIELDS = 8;
    localparam SWEEP_W     = (SLOT_W > POOL_W) ? SLOT_W : POOL_W;

    localparam [1:0] S_INIT   = 2'd0;
    localparam [1:0] S_IDLE   = 2'd1;
    localparam [1:0] S_CLEAR  = 2'd2;
    localparam [1:0] S_SETTLE = 2'd3;

    // ------------------------------------------------------------------------
    // Sweep, swap and snapshot control
    // ------------------------------------------------------------------------
    reg [1:0]         state_reg;
    reg [SWEEP_W-1:0] sweep_reg;
    reg               active_reg;
    reg               snap_pend_reg;
    reg [1:0]         settle_reg;
    reg               snap_done_reg;
    reg               init_done_reg;

    wire sweep_last = &sweep_reg;

    always @(posedge clk) begin
        if (rst) begin
            state_reg     <= S_INIT;
            sweep_reg     <= {SWEEP_W{1'b0}};
            active_reg    <= 1'b0;
            snap_pend_reg <= 1'b0;
            settle_reg    <= 2'd0;
            snap_done_reg <= 1'b0;
            init_done_reg <= 1'b0;
        end else begin
            snap_done_reg <= 1'b0;
            if (snap_req && (state_reg != S_IDLE)) begin
                snap_pend_reg <= 1'b1;
            end

            case (state_reg)
                S_INIT: begin
                    sweep_reg <= sweep_reg + 1'b1;
                    if (sweep_last) begin
                        init_done_reg <= 1'b1;
                        state_reg     <= S_IDLE;
                    end
                end

                S_IDLE: begin
                    if (snap_req || snap_pend_reg) begin
                        snap_pend_reg <= 1'b0;
                        state_reg     <= S_CLEAR;
                    end
                end

                // Updates counted before the swap edge still write the old
                // bank for three clocks, so the done pulse waits for them.
                S_CLEAR: begin
                    sweep_reg <= sweep_reg + 1'b1;
                    if (sweep_last) begin
                        active_reg <= !active_reg;
                        settle_reg <= 2'd2;
                        state_reg  <= S_SETTLE;
                    end
                end

                default: begin
                    if (settle_reg == 2'd0) begin
                        snap_done_reg <= 1'b1;
                        state_reg     <= S_IDLE;
                    end else begin
                        settle_reg <= settle_reg - 1'b1;
                    end
                end
            endcase
        end
    end

    assign snap_init_done = init_done_reg;
    assign snap_done      = snap_done_reg;

    wire [1:0] clear_banks = (state_reg == S_INIT)  ? 2'b11 :
                             (state_reg == S_CLEAR) ? (active_reg ? 2'b01 : 2'b10) :
                                                      2'b00;
    wire       pool_row_in_sweep;

    generate
        if (SWEEP_W > POOL_W) begin : g_pool_sweep
            assign pool_row_in_sweep = (sweep_reg[SWEEP_W-1:POOL_W] == 0);
        end else begin : g_pool_sweep_all
            assign pool_row_in_sweep = 1'b1;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Update requests
    // ------------------------------------------------------------------------
    reg                   slot_upd_reg;
    reg                   pool_upd_reg;
    reg                   upd_bank_reg;
    reg [SLOT_W-1:0]      upd_slot_reg;
    reg [POOL_W-1:0]      upd_pool_reg;
    reg                   upd_new_reg;
    reg [POOL_FIELDS-1:0] upd_counts_reg;

    // Pool fields in group order (POOL_LOOKUP up to POOL_LIMIT)
    wire [POOL_FIELDS-1:0] pool_flags = {cnt_flags[`STL_CF_LIMIT],
                                         cnt_flags[`STL_CF_FLOWLET],
                                         cnt_flags[`STL_CF_EMPTY:`STL_CF_LOOKUP]};

    always @(posedge clk) begin
        if (rst) begin
            slot_upd_reg <= 1'b0;
            pool_upd_reg <= 1'b0;
        end else begin
            slot_upd_reg <= cnt_valid && cnt_flags[`STL_CF_MEMBER];
            pool_upd_reg <= cnt_valid && (|pool_flags);
        end
    end

    always @(posedge clk) begin
        if (cnt_valid) begin
            upd_bank_reg   <= active_reg;
            upd_slot_reg   <= cnt_slot;
            upd_pool_reg   <= cnt_pool;
            upd_new_reg    <= cnt_flags[`STL_CF_NEW];
            upd_counts_reg <= pool_flags;
        end
    end

    // ------------------------------------------------------------------------
    // Host reads of the frozen bank
    // ------------------------------------------------------------------------
    reg        rd_pend_reg;
    reg [3:0]  rd_group_reg;
    reg [11:0] rd_index_reg;
    reg        rd_wait_reg;
    reg        rd_wait_pool_reg;
    reg [2:0]  rd_field_reg;
    reg        rd_done_reg;
    reg [CNT_W-1:0] rd_data_reg;

    wire slot_index_fits;
    wire pool_index_fits;

    generate
        if (SLOT_W < 12) begin : g_slot_index
            assign slot_index_fits = (rd_index_reg[11:SLOT_W] == 0);
        end else begin : g_slot_index_all
            assign slot_index_fits = 1'b1;
        end
        if (POOL_W < 12) begin : g_pool_index
            assign pool_index_fits = (rd_index_reg[11:POOL_W] == 0);
        end else begin : g_pool_index_all
            assign pool_index_fits = 1'b1;
        end
    endgenerate

    wire       rd_slot    = (rd_group_reg <= `STL_CG_SLOT_NEW) && slot_index_fits;
    wire       rd_pool    = (rd_group_reg >= `STL_CG_POOL_LOOKUP) &&
                            (rd_group_reg <= `STL_CG_POOL_LIMIT) && pool_index_fits;
    // Pool groups 2 to 9 take fields 0 to 7, counted modulo 8
    wire [2:0] rd_field   = rd_slot ? {2'b00, rd_group_reg[0]} : rd_group_reg[2:0] - 3'd2;
    wire       slot_ready;
    wire       pool_ready;
    wire       rd_issue   = rd_pend_reg &&
                            ((rd_slot && slot_ready) || (rd_pool && pool_ready));
    wire       rd_nothing = rd_pend_reg && !rd_slot && !rd_pool;

    wire [SLOT_FIELDS*CNT_W-1:0] slot_rd_row;
    wire [POOL_FIELDS*CNT_W-1:0] pool_rd_row;
    wire [CNT_W-1:0]             slot_field = rd_field_reg[0] ? slot_rd_row[CNT_W +: CNT_W] :
                                                                slot_rd_row[0 +: CNT_W];
    wire [CNT_W-1:0]             pool_field = pool_rd_row[rd_field_reg * CNT_W +: CNT_W];

    always @(posedge clk) begin
        if (rst) begin
            rd_pend_reg <= 1'b0;
            rd_wait_reg <= 1'b0;
            rd_done_reg <= 1'b0;
        end else begin
            rd_done_reg <= rd_wait_reg || rd_nothing;
            rd_wait_reg <= rd_issue;
            if (cnt_rd_valid) begin
                rd_pend_reg <= 1'b1;
            end else if (rd_issue || rd_nothing) begin
                rd_pend_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (cnt_rd_valid) begin
            rd_group_reg <= cnt_rd_group;
            rd_index_reg <= cnt_rd_index;
        end
        if (rd_issue) begin
            rd_wait_pool_reg <= rd_pool;
            rd_field_reg     <= rd_field;
        end
        if (rd_nothing) begin
            rd_data_reg <= {CNT_W{1'b0}};
        end else if (rd_wait_reg) begin
            rd_data_reg <= rd_wait_pool_reg ? pool_field : slot_field;
        end
    end

    assign cnt_rd_done = rd_done_reg;
    assign cnt_rd_data = rd_data_reg;

    // ------------------------------------------------------------------------
    // Counter banks
    // ------------------------------------------------------------------------
    stl_out_cbank #(
        .ADDR_W (SLOT_W),
        .FIELDS (SLOT_FIELDS)
    ) u_slot_bank (
        .clk           (clk),
        .rst           (rst),
        .upd_valid     (slot_upd_reg),
        .upd_bank      (upd_bank_reg),
        .upd_addr      (upd_slot_reg),
        .upd_inc       ({upd_new_reg, 1'b1}),
        .clr_en        (clear_banks),
        .clr_addr      (sweep_reg[SLOT_W-1:0]),
        .host_rd_en    (rd_pend_reg && rd_slot),
        .host_rd_bank  (!active_reg),
        .host_rd_addr  (rd_index_reg[SLOT_W-1:0]),
        .host_rd_ready (slot_ready),
        .host_rd_data  (slot_rd_row)
    );

    stl_out_cbank #(
        .ADDR_W (POOL_W),
        .FIELDS (POOL_FIELDS)
    ) u_pool_bank (
        .clk           (clk),
        .rst           (rst),
        .upd_valid     (pool_upd_reg),
        .upd_bank      (upd_bank_reg),
        .upd_addr      (upd_pool_reg),
        .upd_inc       (upd_counts_reg),
        .clr_en        (clear_banks & {2{pool_row_in_sweep}}),
        .clr_addr      (sweep_reg[POOL_W-1:0]),
        .host_rd_en    (rd_pend_reg && rd_pool),
        .host_rd_bank  (!active_reg),
        .host_rd_addr  (rd_index_reg[POOL_W-1:0]),
        .host_rd_ready (pool_ready),
        .host_rd_data  (pool_rd_row)
    );

endmodule
