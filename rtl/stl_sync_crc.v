// ============================================================================
// stl_sync_crc.v : CRC-16 network over a sync record body
// ============================================================================
`include "stl_defs.vh"

module stl_sync_crc #(
    parameter WITH_INIT = 1
) (
    input  wire [`STL_SR_BODY_W-1:0] body,
    output wire [15:0]               crc
);

    localparam BODY_W = `STL_SR_BODY_W;
    localparam [15:0] POLY = `STL_SYNC_CRC_POLY;
    localparam [15:0] INIT = `STL_SYNC_CRC_INIT;

    // ------------------------------------------------------------------------
    // Constant matrix
    // ------------------------------------------------------------------------
    // Body bit i is taken i steps before the end, so its column is the
    // polynomial shifted i more times through the register. The start value
    // is a constant term of its own, shifted through all BODY_W steps.
    function [BODY_W-1:0] crc_row;
        input [3:0]  row;
        reg   [15:0] column;
        integer      i;
        begin
            crc_row = {BODY_W{1'b0}};
            column  = POLY;
            for (i = 0; i < BODY_W; i = i + 1) begin
                crc_row[i] = column[row];
                column     = {column[14:0], 1'b0} ^ (column[15] ? POLY : 16'd0);
            end
        end
    endfunction

    function [15:0] init_term;
        input integer steps;
        reg   [15:0]  value;
        integer       i;
        begin
            value = INIT;
            for (i = 0; i < steps; i = i + 1) begin
                value = {value[14:0], 1'b0} ^ (value[15] ? POLY : 16'd0);
            end
            init_term = value;
        end
    endfunction

    // Without the start value the network gives the share of its own bits,
    // which a second network completes by XOR
    localparam [15:0] INIT_TERM = (WITH_INIT != 0) ? init_term(BODY_W) : 16'd0;

    // ------------------------------------------------------------------------
    // One XOR tree per bit
    // ------------------------------------------------------------------------
    genvar bit_index;
    generate
        for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin : g_bit
            localparam [3:0]        ROW_INDEX = bit_index;
            localparam [BODY_W-1:0] ROW       = crc_row(ROW_INDEX);

            assign crc[bit_index] = (^(body & ROW)) ^ INIT_TERM[bit_index];
        end
    endgenerate

endmodule
