// ============================================================================
// stl_p2c_key.v : candidate key and weight of one bank
// ============================================================================
`include "stl_defs.vh"

module stl_p2c_key #(
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT
) (
    input  wire                      clk,
    input  wire [5:3]                run,

    // Bank read of the candidate, settings of the lookup in stage 3
    input  wire                      candidate,
    input  wire [`STL_LOAD_W-1:0]    state_load,
    input  wire [`STL_LOAD_W-1:0]    state_ecn,
    input  wire [`STL_PEND_W-1:0]    state_pend,
    input  wire [`STL_WEIGHT_W-1:0]  state_weight,
    input  wire                      key_depth,
    input  wire                      key_ecn,

    // Settings of the lookup in stage 4
    input  wire [3:0]                gain,
    input  wire [3:0]                pend_shift,
    input  wire                      weigh,

    output reg  [`STL_LOAD_W-1:0]    key
);

    localparam LOAD_W     = `STL_LOAD_W;
    localparam PEND_W     = `STL_PEND_W;
    localparam WEIGHT_W   = `STL_WEIGHT_W;
    localparam RECIP_W    = `STL_RECIP_W;
    localparam FRAC_W     = 16;
    localparam ECN_FRAC   = 8;
    localparam SHIFT_MAX  = 15;
    localparam ECN_WIDE_W = LOAD_W + SHIFT_MAX;
    localparam SUM_W      = LOAD_W + PEND_W + 1;

    // ------------------------------------------------------------------------
    // Stage 3: bank data
    // ------------------------------------------------------------------------
    // A term that the key leaves out is zeroed here, and so is every term of
    // a bank that was not read.
    reg  [LOAD_W-1:0]   load4_reg;
    reg  [LOAD_W-1:0]   ecn4_reg;
    reg  [PEND_W-1:0]   pend4_reg;
    reg  [WEIGHT_W-1:0] weight4_reg;

    always @(posedge clk) begin
        if (run[3]) begin
            load4_reg   <= state_load & {LOAD_W{candidate && key_depth}};
            ecn4_reg    <= state_ecn & {LOAD_W{candidate && key_ecn}};
            pend4_reg   <= state_pend & {PEND_W{candidate}};
            weight4_reg <= state_weight & {WEIGHT_W{candidate}};
        end
    end

    // ------------------------------------------------------------------------
    // Stage 4: key, saturated to 16 bits
    // ------------------------------------------------------------------------
    // The ECN term is not clamped on its own. Every term is non-negative, so
    // the one saturation of the sum gives the same key as a clamp would.
    wire [SUM_W-1:0]      pend_term = {{(SUM_W-PEND_W){1'b0}}, pend4_reg} << pend_shift;
    wire [ECN_WIDE_W-1:0] ecn_wide  = {{SHIFT_MAX{1'b0}}, ecn4_reg} << gain;
    wire [SUM_W-1:0]      ecn_term  = {{(SUM_W+ECN_FRAC-ECN_WIDE_W){1'b0}}, ecn_wide[ECN_WIDE_W-1:ECN_FRAC]};
    wire [SUM_W-1:0]      load_term = {{(SUM_W-LOAD_W){1'b0}}, load4_reg};

    // Carry-save row ahead of the add
    wire [SUM_W-1:0]      save_sum   = load_term ^ ecn_term ^ pend_term;
    wire [SUM_W-1:0]      save_carry = (load_term & ecn_term) | (load_term & pend_term) |
                                       (ecn_term & pend_term);
    wire [SUM_W:0]        key_sum    = {1'b0, save_sum} + {save_carry, 1'b0};
    wire [LOAD_W-1:0]     key_sat    = (|key_sum[SUM_W:LOAD_W]) ? {LOAD_W{1'b1}} : key_sum[LOAD_W-1:0];

    wire                  unused_key = ^ecn_wide[ECN_FRAC-1:0];

    // ------------------------------------------------------------------------
    // Stages 5 and 6: weight
    // ------------------------------------------------------------------------
    // An unweighted key is multiplied by 2^16
    wire [RECIP_W-1:0]        unit = {1'b1, {(RECIP_W-1){1'b0}}};
    wire [RECIP_W-1:0]        recip;
    reg  [LOAD_W-1:0]         key5_reg;
    reg  [RECIP_W-1:0]        recip5_reg;
    wire [LOAD_W+RECIP_W-1:0] scaled = key5_reg * recip5_reg;

    generate
        if (HAS_WEIGHT != 0) begin : g_recip
            stl_recip u_recip (
                .weight (weight4_reg),
                .recip  (recip)
            );
        end else begin : g_no_recip
            wire unused_weight = ^weight4_reg;

            assign recip = unit;
        end
    endgenerate

    always @(posedge clk) begin
        if (run[4]) begin
            key5_reg   <= key_sat;
            recip5_reg <= weigh ? recip : unit;
        end
        if (run[5]) begin
            key <= scaled[FRAC_W +: LOAD_W];
        end
    end

    wire unused_scaled = ^{scaled[LOAD_W+RECIP_W-1], scaled[FRAC_W-1:0]};

endmodule
