// ============================================================================
// stl_tel_avg.v : one EWMA and its published-value hysteresis
// ============================================================================
`include "stl_defs.vh"

module stl_tel_avg (
    input  wire                        clk,

    // Stage 2
    input  wire                        u2_valid,
    input  wire                        u2_record,
    input  wire [`STL_LOAD_W-1:0]      u2_sample,
    input  wire [`STL_EWMA_W-1:0]      u2_ewma,

    // Stage 3
    input  wire                        u3_valid,
    input  wire [`STL_LOAD_W-1:0]      u3_sample,
    input  wire [`STL_EWMA_W-1:0]      u3_ewma,
    input  wire                        u3_seed,
    input  wire [3:0]                  u3_alpha,
    output wire                        u3_record,
    output wire [`STL_EWMA_W-1:0]      u3_ewma_next,

    // Stage 4
    input  wire [`STL_EWMA_W-1:0]      u4_ewma,
    input  wire [`STL_LOAD_W-1:0]      u4_published,
    input  wire [3:0]                  u4_hyst,
    output wire                        u4_publish,
    output wire [`STL_LOAD_W-1:0]      u4_published_next
);

    reg  [`STL_EWMA_W:0]     u3_diff_reg;
    reg                      u3_record_reg;
    reg                      u4_record_reg;
    reg                      u4_reseed_reg;

    // Stage 2: difference to the sample
    wire [`STL_EWMA_W:0]     u2_target = {1'b0, u2_sample, {`STL_EWMA_FRAC{1'b0}}};
    wire [`STL_EWMA_W:0]     u2_diff   = u2_target - {1'b0, u2_ewma};

    // Stage 3: new EWMA
    wire [`STL_EWMA_W-1:0]   u3_target = {u3_sample, {`STL_EWMA_FRAC{1'b0}}};
    wire [`STL_EWMA_W:0]     u3_step   = $signed(u3_diff_reg) >>> u3_alpha;
    wire [`STL_EWMA_W:0]     u3_sum    = {1'b0, u3_ewma} + u3_step;
    wire                     unused_sum = &{1'b0, u3_sum[`STL_EWMA_W]};

    assign u3_record    = u3_record_reg;
    assign u3_ewma_next = !u3_record_reg ? u3_ewma :
                          u3_seed        ? u3_target :
                                           u3_sum[`STL_EWMA_W-1:0];

    // Stage 4: hysteresis on the published value
    wire [`STL_LOAD_W-1:0]   u4_candidate = u4_ewma[`STL_EWMA_FRAC +: `STL_LOAD_W];
    wire [`STL_LOAD_W:0]     u4_up        = {1'b0, u4_candidate} - {1'b0, u4_published};
    wire [`STL_LOAD_W-1:0]   u4_down      = u4_published - u4_candidate;
    wire [`STL_LOAD_W-1:0]   u4_distance  = u4_up[`STL_LOAD_W] ? u4_down : u4_up[`STL_LOAD_W-1:0];

    assign u4_publish        = u4_record_reg &&
                               (u4_reseed_reg || ((u4_distance >> u4_hyst) != {`STL_LOAD_W{1'b0}}));
    assign u4_published_next = u4_publish ? u4_candidate : u4_published;

    wire unused_ewma = &{1'b0, u4_ewma[`STL_EWMA_FRAC-1:0]};

    always @(posedge clk) begin
        if (u2_valid) begin
            u3_diff_reg   <= u2_diff;
            u3_record_reg <= u2_record;
        end
        if (u3_valid) begin
            u4_record_reg <= u3_record_reg;
            u4_reseed_reg <= u3_seed;
        end
    end

endmodule
