// ============================================================================
// stl_ftab_merge.v : applies one table write to a bucket view
// ============================================================================
`include "stl_defs.vh"

module stl_ftab_merge (
    input  wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]     in_data,
    input  wire [`STL_LOC_WAYS-1:0]                in_hit,
    input  wire [`STL_LOC_WAYS-1:0]                in_corr,
    input  wire [`STL_LOC_WAYS-1:0]                in_lost,
    input  wire [`STL_LOC_WAYS-1:0]                in_stored,
    input  wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] in_syndrome,

    input  wire                                    key_eq,
    input  wire                                    bkt_a_eq,
    input  wire                                    bkt_b_eq,

    input  wire [`STL_LOC_WAYS-1:0]                wb_new,
    input  wire [`STL_ENT_W-1:0]                   wb_entry,
    input  wire                                    wb_inject_corr,
    input  wire                                    wb_inject_lost,
    input  wire                                    wb_inject_stored,
    input  wire [`STL_ENT_CHECK_W-1:0]             wb_syndrome,
    input  wire [`STL_LOC_WAYS-1:0]                wb_inv,
    input  wire [`STL_LOC_WAYS-1:0]                wb_scrub,
    input  wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]     wb_scrub_data,

    output reg  [`STL_LOC_WAYS*`STL_ENT_W-1:0]     out_data,
    output reg  [`STL_LOC_WAYS-1:0]                out_hit,
    output reg  [`STL_LOC_WAYS-1:0]                out_corr,
    output reg  [`STL_LOC_WAYS-1:0]                out_lost,
    output reg  [`STL_LOC_WAYS-1:0]                out_stored,
    output reg  [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] out_syndrome
);

    localparam ENT_W = `STL_ENT_W;
    localparam CHK_W = `STL_ENT_CHECK_W;

    reg [ENT_W-1:0] lost_entry;

    always @(*) begin
        lost_entry = wb_entry;
        lost_entry[`STL_ENT_VALID] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Per way
    // ------------------------------------------------------------------------
    integer way;
    reg     same_bucket;

    always @(*) begin
        out_data     = in_data;
        out_hit      = in_hit;
        out_corr     = in_corr;
        out_lost     = in_lost;
        out_stored   = in_stored;
        out_syndrome = in_syndrome;

        for (way = 0; way < `STL_LOC_WAYS; way = way + 1) begin
            same_bucket = (way < `STL_LOC_B_LSB) ? bkt_a_eq : bkt_b_eq;

            // A write with an injected double error reads back as a lost way
            if (same_bucket && wb_new[way]) begin
                out_data[way*ENT_W +: ENT_W]     = wb_inject_lost ? lost_entry : wb_entry;
                out_hit[way]                     = key_eq && !wb_inject_lost;
                out_corr[way]                    = wb_inject_corr;
                out_lost[way]                    = wb_inject_lost;
                out_stored[way]                  = wb_inject_stored;
                out_syndrome[way*CHK_W +: CHK_W] = wb_syndrome;
            end else if (same_bucket && wb_inv[way]) begin
                out_data[way*ENT_W +: ENT_W]     = {ENT_W{1'b0}};
                out_hit[way]                     = 1'b0;
                out_corr[way]                    = 1'b0;
                out_lost[way]                    = 1'b0;
                out_stored[way]                  = 1'b0;
                out_syndrome[way*CHK_W +: CHK_W] = {CHK_W{1'b0}};
            end else if (same_bucket && wb_scrub[way]) begin
                out_data[way*ENT_W +: ENT_W]     = wb_scrub_data[way*ENT_W +: ENT_W];
                out_corr[way]                    = 1'b0;
                out_syndrome[way*CHK_W +: CHK_W] = {CHK_W{1'b0}};
            end
        end
    end

endmodule
