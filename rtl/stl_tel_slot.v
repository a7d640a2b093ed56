// ============================================================================
// stl_tel_slot.v : per-slot EWMA, publish and stale update pipeline
// ============================================================================
`include "stl_defs.vh"

module stl_tel_slot #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          init_active,
    input  wire [SLOT_W-1:0]             init_row,

    // Issued operation
    input  wire                          op_valid,
    input  wire [1:0]                    op_kind,
    input  wire [SLOT_W-1:0]             op_slot,
    input  wire [`STL_LOAD_W-1:0]        op_sample,
    input  wire [POOL_W-1:0]             op_pool,
    input  wire                          op_assigned,
    input  wire [`STL_STAMP_W-1:0]       now_units,
    output wire                          hold_valid,
    output wire [SLOT_W-1:0]             hold_slot,
    output wire                          credit_ok,

    // Pool parameters {limit, hyst, alpha} by pool number
    input  wire [(1<<POOL_W)*24-1:0]     pool_params,

    // Writes to the load banks
    output wire                          tel_wr_valid,
    input  wire                          tel_wr_ready,
    output wire                          tel_wr_kind,
    output wire [SLOT_W-1:0]             tel_wr_slot,
    output wire                          tel_wr_load_en,
    output wire [`STL_LOAD_W-1:0]        tel_wr_load
);

    localparam [1:0] OP_RECORD = 2'd0;
    localparam [1:0] OP_SWEEP  = 2'd1;
    localparam [1:0] OP_RESET  = 2'd2;

    // State fields, low to high: pool, assigned, stale, fresh, stamp, pub, ewma
    localparam ST_POOL     = 0;
    localparam ST_ASSIGNED = POOL_W;
    localparam ST_STALE    = POOL_W + 1;
    localparam ST_FRESH    = POOL_W + 2;
    localparam ST_STAMP    = POOL_W + 3;
    localparam ST_PUB      = ST_STAMP + `STL_STAMP_W;
    localparam ST_EWMA     = ST_PUB + `STL_LOAD_W;
    localparam STATE_W     = ST_EWMA + `STL_EWMA_W;

    localparam OUT_DEPTH_W = 3;
    localparam OUT_W       = 1 + SLOT_W + 1 + `STL_LOAD_W;

    localparam [STATE_W-1:0] STATE_INIT = {{`STL_EWMA_W{1'b0}}, {`STL_LOAD_W{1'b0}},
                                           {`STL_STAMP_W{1'b0}}, 1'b1, 1'b0, 1'b0,
                                           {POOL_W{1'b0}}};

    function [STATE_W-1:0] pack_state;
        input [`STL_EWMA_W-1:0]  ewma;
        input [`STL_LOAD_W-1:0]  pub;
        input [`STL_STAMP_W-1:0] stamp;
        input                    fresh;
        input                    stale;
        input                    assigned;
        input [POOL_W-1:0]       pool;
        begin
            pack_state = {ewma, pub, stamp, fresh, stale, assigned, pool};
        end
    endfunction

    // ========================================================================
    // Telemetry state RAM
    // ========================================================================
    reg                   u5_valid_reg;
    reg  [1:0]            u5_kind_reg;
    reg  [SLOT_W-1:0]     u5_slot_reg;
    reg  [STATE_W-1:0]    u5_out_reg;
    reg                   u5_push_reg;
    reg                   u5_load_en_reg;

    wire [STATE_W-1:0]    ram_data;
    wire                  ram_write = u5_valid_reg && ((u5_kind_reg != OP_SWEEP) || u5_push_reg);

    stl_ram_1r1w #(
        .WIDTH  (STATE_W),
        .ADDR_W (SLOT_W)
    ) u_state (
        .clk     (clk),
        .wr_en   (init_active || ram_write),
        .wr_addr (init_active ? init_row : u5_slot_reg),
        .wr_data (init_active ? STATE_INIT : u5_out_reg),
        .rd_en   (op_valid && (op_kind != OP_RESET)),
        .rd_addr (op_slot),
        .rd_data (ram_data)
    );

    // ========================================================================
    // Pipeline registers
    // ========================================================================
    reg                         u1_valid_reg;
    reg  [1:0]                  u1_kind_reg;
    reg  [SLOT_W-1:0]           u1_slot_reg;
    reg  [`STL_LOAD_W-1:0]      u1_sample_reg;
    reg  [`STL_STAMP_W-1:0]     u1_now_reg;
    reg  [STATE_W-1:0]          u1_reset_reg;

    reg                         u2_valid_reg;
    reg  [1:0]                  u2_kind_reg;
    reg  [SLOT_W-1:0]           u2_slot_reg;
    reg  [`STL_LOAD_W-1:0]      u2_sample_reg;
    reg  [`STL_STAMP_W-1:0]     u2_now_reg;
    reg  [STATE_W-1:0]          u2_state_reg;

    reg                         u3_valid_reg;
    reg  [1:0]                  u3_kind_reg;
    reg  [SLOT_W-1:0]           u3_slot_reg;
    reg  [`STL_LOAD_W-1:0]      u3_sample_reg;
    reg  [`STL_STAMP_W-1:0]     u3_now_reg;
    reg  [STATE_W-1:0]          u3_state_reg;
    reg  [`STL_EWMA_W:0]        u3_diff_reg;
    reg  [`STL_STAMP_W-1:0]     u3_age_reg;
    reg  [3:0]                  u3_alpha_reg;
    reg  [3:0]                  u3_hyst_reg;
    reg  [`STL_STAMP_W-1:0]     u3_limit_reg;

    reg                         u4_valid_reg;
    reg  [1:0]                  u4_kind_reg;
    reg  [SLOT_W-1:0]           u4_slot_reg;
    reg  [`STL_STAMP_W-1:0]     u4_now_reg;
    reg  [STATE_W-1:0]          u4_state_reg;
    reg  [`STL_EWMA_W-1:0]      u4_ewma_reg;
    reg                         u4_reseed_reg;
    reg                         u4_expired_reg;
    reg  [3:0]                  u4_hyst_reg;

    // ========================================================================
    // Stage outputs
    // ========================================================================

    // Stage 2: EWMA difference, stamp age and pool parameters
    wire [23:0]              u2_params = pool_params[u2_state_reg[ST_POOL +: POOL_W]*24 +: 24];
    wire [`STL_EWMA_W:0]     u2_diff   = {1'b0, u2_sample_reg, {`STL_EWMA_FRAC{1'b0}}} -
                                         {1'b0, u2_state_reg[ST_EWMA +: `STL_EWMA_W]};
    wire [`STL_STAMP_W-1:0]  u2_age    = u2_now_reg - u2_state_reg[ST_STAMP +: `STL_STAMP_W];

    // Stage 3: new EWMA and stale decision
    wire                     u3_reseed  = u3_state_reg[ST_FRESH] || u3_state_reg[ST_STALE];
    wire [`STL_EWMA_W:0]     u3_step    = $signed(u3_diff_reg) >>> u3_alpha_reg;
    wire [`STL_EWMA_W:0]     u3_sum     = {1'b0, u3_state_reg[ST_EWMA +: `STL_EWMA_W]} + u3_step;
    wire [`STL_EWMA_W-1:0]   u3_ewma    = u3_reseed ? {u3_sample_reg, {`STL_EWMA_FRAC{1'b0}}} :
                                                      u3_sum[`STL_EWMA_W-1:0];
    wire                     unused_sum = u3_sum[`STL_EWMA_W];
    wire                     u3_expired = u3_state_reg[ST_ASSIGNED] && !u3_state_reg[ST_STALE] &&
                                          (u3_limit_reg != {`STL_STAMP_W{1'b0}}) &&
                                          (u3_age_reg > u3_limit_reg);

    // Stage 4: hysteresis on the published load
    wire [`STL_LOAD_W-1:0]   u4_cand    = u4_ewma_reg[`STL_EWMA_W-1:`STL_EWMA_FRAC];
    wire [`STL_LOAD_W-1:0]   u4_pub     = u4_state_reg[ST_PUB +: `STL_LOAD_W];
    wire [`STL_LOAD_W:0]     u4_up      = {1'b0, u4_cand} - {1'b0, u4_pub};
    wire [`STL_LOAD_W-1:0]   u4_down    = u4_pub - u4_cand;
    wire [`STL_LOAD_W-1:0]   u4_dist    = u4_up[`STL_LOAD_W] ? u4_down : u4_up[`STL_LOAD_W-1:0];
    wire                     u4_publish = u4_reseed_reg || ((u4_dist >> u4_hyst_reg) != {`STL_LOAD_W{1'b0}});
    wire [`STL_LOAD_W-1:0]   u4_pub_new = u4_publish ? u4_cand : u4_pub;

    // Output state of each stage
    wire [STATE_W-1:0] u3_out =
        (u3_kind_reg == OP_RECORD) ?
            pack_state(u3_ewma, u3_state_reg[ST_PUB +: `STL_LOAD_W], u3_now_reg, 1'b0, 1'b0,
                       u3_state_reg[ST_ASSIGNED], u3_state_reg[ST_POOL +: POOL_W]) :
        (u3_kind_reg == OP_SWEEP) ?
            (u3_state_reg | ({{(STATE_W-1){1'b0}}, u3_expired} << ST_STALE)) :
            u3_state_reg;

    wire [STATE_W-1:0] u4_out =
        (u4_kind_reg == OP_RECORD) ?
            pack_state(u4_ewma_reg, u4_pub_new, u4_now_reg, 1'b0, 1'b0,
                       u4_state_reg[ST_ASSIGNED], u4_state_reg[ST_POOL +: POOL_W]) :
        (u4_kind_reg == OP_SWEEP) ?
            (u4_state_reg | ({{(STATE_W-1){1'b0}}, u4_expired_reg} << ST_STALE)) :
            u4_state_reg;

    // ========================================================================
    // Forwarding
    // ========================================================================
    wire hit3_u1 = u3_valid_reg && (u3_slot_reg == u1_slot_reg);
    wire hit4_u1 = u4_valid_reg && (u4_slot_reg == u1_slot_reg);
    wire hit5_u1 = u5_valid_reg && (u5_slot_reg == u1_slot_reg);
    wire hit4_u2 = u4_valid_reg && (u4_slot_reg == u2_slot_reg) && (u2_kind_reg != OP_RESET);

    // State read by stage 2, from the youngest older operation on the slot
    wire [STATE_W-1:0] u1_state =
        (u1_kind_reg == OP_RESET) ? u1_reset_reg :
        hit3_u1 ? u3_out :
        hit4_u1 ? u4_out :
        hit5_u1 ? u5_out_reg : ram_data;

    // A record that was in stage 3 when this one took its state has its
    // published load ready now, one stage later
    wire [`STL_LOAD_W-1:0] u2_pub_fwd =
        hit4_u2 ? u4_out[ST_PUB +: `STL_LOAD_W] : u2_state_reg[ST_PUB +: `STL_LOAD_W];

    // ========================================================================
    // Pipeline
    // ========================================================================
    always @(posedge clk) begin
        if (rst) begin
            u1_valid_reg <= 1'b0;
            u2_valid_reg <= 1'b0;
            u3_valid_reg <= 1'b0;
            u4_valid_reg <= 1'b0;
            u5_valid_reg <= 1'b0;
        end else begin
            u1_valid_reg <= op_valid;
            u2_valid_reg <= u1_valid_reg;
            u3_valid_reg <= u2_valid_reg;
            u4_valid_reg <= u3_valid_reg;
            u5_valid_reg <= u4_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (op_valid) begin
            u1_kind_reg   <= op_kind;
            u1_slot_reg   <= op_slot;
            u1_sample_reg <= op_sample;
            u1_now_reg    <= now_units;
            u1_reset_reg  <= pack_state({`STL_EWMA_W{1'b0}}, {`STL_LOAD_W{1'b0}}, now_units,
                                        1'b1, 1'b0, op_assigned, op_pool);
        end

        if (u1_valid_reg) begin
            u2_kind_reg   <= u1_kind_reg;
            u2_slot_reg   <= u1_slot_reg;
            u2_sample_reg <= u1_sample_reg;
            u2_now_reg    <= u1_now_reg;
            u2_state_reg  <= u1_state;
        end

        if (u2_valid_reg) begin
            u3_kind_reg   <= u2_kind_reg;
            u3_slot_reg   <= u2_slot_reg;
            u3_sample_reg <= u2_sample_reg;
            u3_now_reg    <= u2_now_reg;
            u3_state_reg  <= {u2_state_reg[STATE_W-1:ST_PUB+`STL_LOAD_W], u2_pub_fwd,
                              u2_state_reg[ST_PUB-1:0]};
            u3_diff_reg   <= u2_diff;
            u3_age_reg    <= u2_age;
            u3_alpha_reg  <= u2_params[3:0];
            u3_hyst_reg   <= u2_params[7:4];
            u3_limit_reg  <= u2_params[23:8];
        end

        if (u3_valid_reg) begin
            u4_kind_reg    <= u3_kind_reg;
            u4_slot_reg    <= u3_slot_reg;
            u4_now_reg     <= u3_now_reg;
            u4_state_reg   <= u3_state_reg;
            u4_ewma_reg    <= u3_ewma;
            u4_reseed_reg  <= u3_reseed;
            u4_expired_reg <= u3_expired && (u3_kind_reg == OP_SWEEP);
            u4_hyst_reg    <= u3_hyst_reg;
        end

        if (u4_valid_reg) begin
            u5_kind_reg    <= u4_kind_reg;
            u5_slot_reg    <= u4_slot_reg;
            u5_out_reg     <= u4_out;
            u5_push_reg    <= (u4_kind_reg != OP_SWEEP) || u4_expired_reg;
            u5_load_en_reg <= (u4_kind_reg == OP_RECORD) ? u4_publish : (u4_kind_reg == OP_SWEEP);
        end
    end

    // ========================================================================
    // Write queue to the load banks
    // ========================================================================
    // The load unit keeps its stale marks from this queue alone, so a mark
    // set by a sweep step and cleared by a slot reset lands in the order of
    // this pipeline. A stale write carries the mark in its enable bit, set
    // by a sweep step and clear for a slot reset.
    wire [OUT_DEPTH_W:0] out_count;
    wire                 out_space;
    wire [OUT_W-1:0]     out_data;
    wire                 out_push = u5_valid_reg && u5_push_reg;
    wire                 out_kind = (u5_kind_reg == OP_RECORD) ? `STL_TW_ACCEPT : `STL_TW_STALE;

    stl_fifo #(
        .WIDTH   (OUT_W),
        .DEPTH_W (OUT_DEPTH_W)
    ) u_out (
        .clk     (clk),
        .rst     (rst),
        .s_valid (out_push),
        .s_ready (out_space),
        .s_data  ({out_kind, u5_slot_reg, u5_load_en_reg, u5_out_reg[ST_PUB +: `STL_LOAD_W]}),
        .m_valid (tel_wr_valid),
        .m_ready (tel_wr_ready),
        .m_data  (out_data),
        .count   (out_count)
    );

    assign tel_wr_kind    = out_data[OUT_W-1];
    assign tel_wr_slot    = out_data[`STL_LOAD_W + 1 +: SLOT_W];
    assign tel_wr_load_en = out_data[`STL_LOAD_W];
    assign tel_wr_load    = out_data[`STL_LOAD_W-1:0];

    // Every operation in flight may push one write, so issue waits until
    // the queue can take all of them.
    wire [2:0] in_flight = {2'b0, u1_valid_reg} + {2'b0, u2_valid_reg} + {2'b0, u3_valid_reg} +
                           {2'b0, u4_valid_reg} + {2'b0, u5_valid_reg};

    wire unused_space = out_space;

    assign credit_ok  = ({1'b0, out_count} + {2'b0, in_flight}) < (1 << OUT_DEPTH_W);
    assign hold_valid = u1_valid_reg;
    assign hold_slot  = u1_slot_reg;

endmodule
