// ============================================================================
// stl_hash.v : two-stage CRC network over the flow key
// ============================================================================
`include "stl_defs.vh"

module stl_hash #(
    parameter        WIDTH  = 64,
    parameter [63:0] POLY   = `STL_POLY_FP,
    parameter        CHUNKS = 4
) (
    input  wire                  clk,
    input  wire                  load,
    input  wire [`STL_KEY_W-1:0] key,
    output wire [WIDTH-1:0]      hash
);

    localparam KEY_W   = `STL_KEY_W;
    localparam CHUNK_W = (KEY_W + CHUNKS - 1) / CHUNKS;
    localparam PAD_W   = CHUNK_W * CHUNKS;
    localparam ROW_W   = $clog2(WIDTH);

    // ------------------------------------------------------------------------
    // Constant matrix
    // ------------------------------------------------------------------------
    // Row j has bit i set when key bit i feeds hash bit j. With a zero start
    // value, key bit i alone leaves the polynomial shifted i more times
    // through the register, so each column follows from the one before.
    function [PAD_W-1:0] crc_row;
        input [ROW_W-1:0] row;
        reg   [WIDTH-1:0] column;
        integer           i;
        begin
            crc_row = {PAD_W{1'b0}};
            column  = POLY[WIDTH-1:0];
            for (i = 0; i < KEY_W; i = i + 1) begin
                crc_row[i] = column[row];
                column     = {column[WIDTH-2:0], 1'b0} ^
                             (column[WIDTH-1] ? POLY[WIDTH-1:0] : {WIDTH{1'b0}});
            end
        end
    endfunction

    wire [PAD_W-1:0] key_padded;

    generate
        if (PAD_W > KEY_W) begin : g_pad
            assign key_padded = {{(PAD_W - KEY_W){1'b0}}, key};
        end else begin : g_no_pad
            assign key_padded = key;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Partial sums per chunk, combined in the next stage
    // ------------------------------------------------------------------------
    wire [WIDTH*CHUNKS-1:0] part_next;
    reg  [WIDTH*CHUNKS-1:0] part_reg;

    genvar bit_index;
    genvar chunk;
    generate
        for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
            localparam [ROW_W-1:0] ROW_INDEX = bit_index;
            localparam [PAD_W-1:0] ROW       = crc_row(ROW_INDEX);

            for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
                localparam [CHUNK_W-1:0] MASK = ROW[chunk * CHUNK_W +: CHUNK_W];

                assign part_next[bit_index * CHUNKS + chunk] =
                    ^(key_padded[chunk * CHUNK_W +: CHUNK_W] & MASK);
            end

            assign hash[bit_index] = ^part_reg[bit_index * CHUNKS +: CHUNKS];
        end
    endgenerate

    always @(posedge clk) begin
        if (load) begin
            part_reg <= part_next;
        end
    end

endmodule
