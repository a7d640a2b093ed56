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
    input  wire                          op_ecn,
    input  wire [POOL_W-1:0]             op_pool,
    input  wire                          op_assigned,
    input  wire [`STL_STAMP_W-1:0]       now_units,
    output wire                          hold_valid,
    output wire [SLOT_W-1:0]             hold_slot,
    output wire                          credit_ok,

    // Pool parameters by pool number, fields as in stl_tel
    input  wire [(1<<POOL_W)*`STL_TPAR_W-1:0]     pool_params,

    // Writes to the load banks
    output wire                          tel_wr_valid,
    input  wire                          tel_wr_ready,
    output wire                          tel_wr_kind,
    output wire [SLOT_W-1:0]             tel_wr_slot,
    output wire                          tel_wr_load_en,
    output wire [`STL_LOAD_W-1:0]        tel_wr_load,
    output wire                          tel_wr_ecn_en,
    output wire [`STL_LOAD_W-1:0]        tel_wr_ecn,
    output wire                          tel_wr_fresh,
    output wire                          tel_wr_retire,
    output wire                          tel_wr_pclear
);

    localparam [1:0] OP_RECORD = 2'd0;
    localparam [1:0] OP_SWEEP  = 2'd1;
    localparam [1:0] OP_RESET  = 2'd2;

    // Pool parameter fields
    localparam PP_ALPHA     = `STL_TPAR_ALPHA;
    localparam PP_HYST      = `STL_TPAR_HYST;
    localparam PP_LIMIT     = `STL_TPAR_LIMIT;
    localparam PP_DEPTH_ON  = `STL_TPAR_DEPTH_ON;
    localparam PP_ECN_ON    = `STL_TPAR_ECN_ON;
    localparam PP_ECN_ALPHA = `STL_TPAR_ECN_ALPHA;
    localparam PP_ECN_HYST  = `STL_TPAR_ECN_HYST;
    localparam PARAM_W      = `STL_TPAR_W;

    // State fields, low to high
    localparam ST_POOL       = 0;
    localparam ST_ASSIGNED   = POOL_W;
    localparam ST_STALE      = POOL_W + 1;
    localparam ST_PCLR       = POOL_W + 2;
    localparam ST_DEPTH_SEED = POOL_W + 3;
    localparam ST_ECN_SEED   = POOL_W + 4;
    localparam ST_STAMP      = POOL_W + 5;
    localparam ST_DEPTH_PUB  = ST_STAMP + `STL_STAMP_W;
    localparam ST_ECN_PUB    = ST_DEPTH_PUB + `STL_LOAD_W;
    localparam ST_DEPTH_EWMA = ST_ECN_PUB + `STL_LOAD_W;
    localparam ST_ECN_EWMA   = ST_DEPTH_EWMA + `STL_EWMA_W;
    localparam STATE_W       = ST_ECN_EWMA + `STL_EWMA_W;

    localparam OUT_DEPTH_W = 3;
    localparam OUT_W       = SLOT_W + 2 * `STL_LOAD_W + 6;

    function [STATE_W-1:0] reset_state;
        input [`STL_STAMP_W-1:0] stamp;
        input                    assigned;
        input [POOL_W-1:0]       pool;
        begin
            reset_state = {{(2 * `STL_EWMA_W + 2 * `STL_LOAD_W){1'b0}}, stamp,
                           2'b11, 1'b0, 1'b0, assigned, pool};
        end
    endfunction

    localparam [STATE_W-1:0] STATE_INIT = {{(2 * `STL_EWMA_W + 2 * `STL_LOAD_W + `STL_STAMP_W){1'b0}},
                                           2'b11, 1'b0, 1'b0, 1'b0, {POOL_W{1'b0}}};

    // ========================================================================
    // Telemetry state RAM
    // ========================================================================
    reg                   u5_valid_reg;
    reg  [1:0]            u5_kind_reg;
    reg  [SLOT_W-1:0]     u5_slot_reg;
    reg  [STATE_W-1:0]    u5_out_reg;
    reg                   u5_push_reg;
    reg                   u5_load_en_reg;
    reg                   u5_ecn_en_reg;
    reg                   u5_fresh_reg;
    reg                   u5_retire_reg;
    reg                   u5_pclear_reg;

    wire [STATE_W-1:0]    ram_data;
    wire                  ram_write = u5_valid_reg && u5_push_reg;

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
    reg                         u1_ecn_reg;
    reg  [`STL_STAMP_W-1:0]     u1_now_reg;
    reg  [STATE_W-1:0]          u1_reset_reg;

    reg                         u2_valid_reg;
    reg  [1:0]                  u2_kind_reg;
    reg  [SLOT_W-1:0]           u2_slot_reg;
    reg  [`STL_LOAD_W-1:0]      u2_sample_reg;
    reg                         u2_ecn_reg;
    reg  [`STL_STAMP_W-1:0]     u2_now_reg;
    reg  [STATE_W-1:0]          u2_state_reg;

    reg                         u3_valid_reg;
    reg  [1:0]                  u3_kind_reg;
    reg  [SLOT_W-1:0]           u3_slot_reg;
    reg  [`STL_LOAD_W-1:0]      u3_sample_reg;
    reg  [`STL_STAMP_W-1:0]     u3_now_reg;
    reg  [STATE_W-1:0]          u3_state_reg;
    reg  [`STL_STAMP_W-1:0]     u3_age_reg;
    reg  [3:0]                  u3_alpha_reg;
    reg  [3:0]                  u3_hyst_reg;
    reg  [`STL_STAMP_W-1:0]     u3_limit_reg;
    reg                         u3_in_key_reg;
    reg                         u3_retires_reg;

    reg                         u4_valid_reg;
    reg  [1:0]                  u4_kind_reg;
    reg  [SLOT_W-1:0]           u4_slot_reg;
    reg  [STATE_W-1:0]          u4_state_reg;
    reg                         u4_mark_reg;
    reg  [3:0]                  u4_hyst_reg;
    reg                         u4_fresh_reg;
    reg                         u4_retire_reg;
    reg                         u4_pclear_reg;

    // ========================================================================
    // Stage outputs
    // ========================================================================

    // Stage 2: stamp age and pool parameters
    wire [PARAM_W-1:0]       u2_params     = pool_params[u2_state_reg[ST_POOL +: POOL_W]*PARAM_W +: PARAM_W];
    wire [`STL_STAMP_W-1:0]  u2_age        = u2_now_reg - u2_state_reg[ST_STAMP +: `STL_STAMP_W];

    // Key membership of the record's kind under the active settings
    wire                     u2_record     = (u2_kind_reg == OP_RECORD);
    wire                     u2_depth_on   = u2_params[PP_DEPTH_ON];
    wire                     u2_ecn_on     = u2_params[PP_ECN_ON];
    wire                     u2_in_key     = u2_ecn_reg ? u2_ecn_on : u2_depth_on;
    wire                     u2_retires    = u2_ecn_reg ? (u2_ecn_on && !u2_depth_on) : u2_depth_on;

    // Stage 3: stale decision
    wire                     u3_expired = u3_state_reg[ST_ASSIGNED] && !u3_state_reg[ST_STALE] &&
                                          (u3_limit_reg != {`STL_STAMP_W{1'b0}}) &&
                                          (u3_age_reg > u3_limit_reg);
    wire                     u3_mark    = (u3_kind_reg == OP_SWEEP) && u3_expired;

    // ========================================================================
    // Depth and ECN averages
    // ========================================================================
    wire                     u3_depth_rec;
    wire [`STL_EWMA_W-1:0]   u3_depth_ewma;
    wire                     u4_depth_publish;
    wire [`STL_LOAD_W-1:0]   u4_depth_pub;

    wire                     u3_ecn_rec;
    wire [`STL_EWMA_W-1:0]   u3_ecn_ewma;
    wire                     u4_ecn_publish;
    wire [`STL_LOAD_W-1:0]   u4_ecn_pub;

    stl_tel_avg u_depth_avg (
        .clk               (clk),
        .u2_valid          (u2_valid_reg),
        .u2_record         (u2_record && !u2_ecn_reg),
        .u2_sample         (u2_sample_reg),
        .u2_ewma           (u2_state_reg[ST_DEPTH_EWMA +: `STL_EWMA_W]),
        .u3_valid          (u3_valid_reg),
        .u3_sample         (u3_sample_reg),
        .u3_ewma           (u3_state_reg[ST_DEPTH_EWMA +: `STL_EWMA_W]),
        .u3_seed           (u3_state_reg[ST_DEPTH_SEED]),
        .u3_alpha          (u3_alpha_reg),
        .u3_record         (u3_depth_rec),
        .u3_ewma_next      (u3_depth_ewma),
        .u4_ewma           (u4_state_reg[ST_DEPTH_EWMA +: `STL_EWMA_W]),
        .u4_published      (u4_state_reg[ST_DEPTH_PUB +: `STL_LOAD_W]),
        .u4_hyst           (u4_hyst_reg),
        .u4_publish        (u4_depth_publish),
        .u4_published_next (u4_depth_pub)
    );

    stl_tel_avg u_ecn_avg (
        .clk               (clk),
        .u2_valid          (u2_valid_reg),
        .u2_record         (u2_record && u2_ecn_reg),
        .u2_sample         (u2_sample_reg),
        .u2_ewma           (u2_state_reg[ST_ECN_EWMA +: `STL_EWMA_W]),
        .u3_valid          (u3_valid_reg),
        .u3_sample         (u3_sample_reg),
        .u3_ewma           (u3_state_reg[ST_ECN_EWMA +: `STL_EWMA_W]),
        .u3_seed           (u3_state_reg[ST_ECN_SEED]),
        .u3_alpha          (u3_alpha_reg),
        .u3_record         (u3_ecn_rec),
        .u3_ewma_next      (u3_ecn_ewma),
        .u4_ewma           (u4_state_reg[ST_ECN_EWMA +: `STL_EWMA_W]),
        .u4_published      (u4_state_reg[ST_ECN_PUB +: `STL_LOAD_W]),
        .u4_hyst           (u4_hyst_reg),
        .u4_publish        (u4_ecn_publish),
        .u4_published_next (u4_ecn_pub)
    );

    // ========================================================================
    // State out of stages 3 and 4
    // ========================================================================
    reg  [STATE_W-1:0]       u3_out;
    reg  [STATE_W-1:0]       u4_out;

    always @(*) begin
        u3_out = u3_state_reg;
        u3_out[ST_DEPTH_EWMA +: `STL_EWMA_W] = u3_depth_ewma;
        u3_out[ST_ECN_EWMA +: `STL_EWMA_W]   = u3_ecn_ewma;
        if (u3_depth_rec) begin
            u3_out[ST_DEPTH_SEED] = 1'b0;
        end
        if (u3_ecn_rec) begin
            u3_out[ST_ECN_SEED] = 1'b0;
        end
        if (u3_in_key_reg) begin
            u3_out[ST_STAMP +: `STL_STAMP_W] = u3_now_reg;
            u3_out[ST_STALE]                 = 1'b0;
        end
        if (u3_retires_reg) begin
            u3_out[ST_PCLR] = 1'b0;
        end
        if (u3_mark) begin
            u3_out[ST_STALE]      = 1'b1;
            u3_out[ST_PCLR]       = 1'b1;
            u3_out[ST_DEPTH_SEED] = 1'b1;
            u3_out[ST_ECN_SEED]   = 1'b1;
        end
    end

    always @(*) begin
        u4_out = u4_state_reg;
        u4_out[ST_DEPTH_PUB +: `STL_LOAD_W] = u4_depth_pub;
        u4_out[ST_ECN_PUB +: `STL_LOAD_W]   = u4_ecn_pub;
    end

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

    // An operation that was in stage 3 when this one took its state has its
    // published values ready now, one stage later
    localparam PUB_W = 2 * `STL_LOAD_W;

    wire [PUB_W-1:0] u2_pub_fwd = hit4_u2 ? u4_out[ST_DEPTH_PUB +: PUB_W] :
                                            u2_state_reg[ST_DEPTH_PUB +: PUB_W];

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
            u1_ecn_reg    <= op_ecn;
            u1_now_reg    <= now_units;
            u1_reset_reg  <= reset_state(now_units, op_assigned, op_pool);
        end

        if (u1_valid_reg) begin
            u2_kind_reg   <= u1_kind_reg;
            u2_slot_reg   <= u1_slot_reg;
            u2_sample_reg <= u1_sample_reg;
            u2_ecn_reg    <= u1_ecn_reg;
            u2_now_reg    <= u1_now_reg;
            u2_state_reg  <= u1_state;
        end

        if (u2_valid_reg) begin
            u3_kind_reg    <= u2_kind_reg;
            u3_slot_reg    <= u2_slot_reg;
            u3_sample_reg  <= u2_sample_reg;
            u3_now_reg     <= u2_now_reg;
            u3_state_reg   <= {u2_state_reg[STATE_W-1:ST_DEPTH_PUB+PUB_W], u2_pub_fwd,
                               u2_state_reg[ST_DEPTH_PUB-1:0]};
            u3_age_reg     <= u2_age;
            u3_alpha_reg   <= u2_ecn_reg ? u2_params[PP_ECN_ALPHA +: 4] : u2_params[PP_ALPHA +: 4];
            u3_hyst_reg    <= u2_ecn_reg ? u2_params[PP_ECN_HYST +: 4] : u2_params[PP_HYST +: 4];
            u3_limit_reg   <= u2_params[PP_LIMIT +: `STL_STAMP_W];
            u3_in_key_reg  <= u2_record && u2_in_key;
            u3_retires_reg <= u2_record && u2_retires;
        end

        if (u3_valid_reg) begin
            u4_kind_reg   <= u3_kind_reg;
            u4_slot_reg   <= u3_slot_reg;
            u4_state_reg  <= u3_out;
            u4_mark_reg   <= u3_mark;
            u4_hyst_reg   <= u3_hyst_reg;
            u4_fresh_reg  <= u3_in_key_reg;
            u4_retire_reg <= u3_retires_reg;
            u4_pclear_reg <= u3_retires_reg && u3_state_reg[ST_PCLR];
        end

        if (u4_valid_reg) begin
            u5_kind_reg    <= u4_kind_reg;
            u5_slot_reg    <= u4_slot_reg;
            u5_out_reg     <= u4_out;
            u5_push_reg    <= (u4_kind_reg != OP_SWEEP) || u4_mark_reg;
            u5_load_en_reg <= u4_depth_publish || u4_mark_reg;
            u5_ecn_en_reg  <= u4_ecn_publish;
            u5_fresh_reg   <= u4_fresh_reg;
            u5_retire_reg  <= u4_retire_reg;
            u5_pclear_reg  <= u4_pclear_reg;
        end
    end

    // ========================================================================
    // Write queue to the load banks
    // ========================================================================
    // The load unit keeps its stale marks from this queue alone, so a mark
    // set by a sweep step and cleared by a slot reset lands in the order of
    // this pipeline. A stale write carries the mark in its enable bit, set
    // by a sweep step and clear for a slot reset. A record write carries
    // the pending clear only together with its retire. Every record write
    // carries both current published values, whichever enable is set,
    // because the load unit keeps the two in one RAM word.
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
        .s_data  ({out_kind, u5_slot_reg,
                   u5_load_en_reg, u5_out_reg[ST_DEPTH_PUB +: `STL_LOAD_W],
                   u5_ecn_en_reg, u5_out_reg[ST_ECN_PUB +: `STL_LOAD_W],
                   u5_fresh_reg, u5_retire_reg, u5_pclear_reg}),
        .m_valid (tel_wr_valid),
        .m_ready (tel_wr_ready),
        .m_data  (out_data),
        .count   (out_count)
    );

    assign tel_wr_kind    = out_data[OUT_W-1];
    assign tel_wr_slot    = out_data[OUT_W-2 -: SLOT_W];
    assign tel_wr_load_en = out_data[2 * `STL_LOAD_W + 4];
    assign tel_wr_load    = out_data[`STL_LOAD_W + 4 +: `STL_LOAD_W];
    assign tel_wr_ecn_en  = out_data[`STL_LOAD_W + 3];
    assign tel_wr_ecn     = out_data[3 +: `STL_LOAD_W];
    assign tel_wr_fresh   = out_data[2];
    assign tel_wr_retire  = out_data[1];
    assign tel_wr_pclear  = out_data[0];

    // Every operation in flight may push one write, so issue waits until
    // the queue can take all of them.
    wire [2:0] in_flight = {2'b0, u1_valid_reg} + {2'b0, u2_valid_reg} + {2'b0, u3_valid_reg} +
                           {2'b0, u4_valid_reg} + {2'b0, u5_valid_reg};

    wire unused_space = out_space;

    assign credit_ok  = ({1'b0, out_count} + {2'b0, in_flight}) < (1 << OUT_DEPTH_W);
    assign hold_valid = u1_valid_reg;
    assign hold_slot  = u1_slot_reg;

endmodule
