// ============================================================================
// stl_recip.v : reciprocal table of member weights
// ============================================================================
`include "stl_defs.vh"

module stl_recip (
    input  wire [`STL_WEIGHT_W-1:0] weight,
    output wire [`STL_RECIP_W-1:0]  recip
);

    localparam ENTRIES = (1 << `STL_WEIGHT_W);

    wire [`STL_RECIP_W-1:0] entry [0:ENTRIES-1];

    // Weight 0 is never configured. Its entry repeats weight 1 so that an
    // unwritten weight leaves a key unscaled.
    genvar w;
    generate
        for (w = 0; w < ENTRIES; w = w + 1) begin : g_entry
            localparam integer VALUE = (w == 0) ? 65536 : (65536 / w);
            assign entry[w] = VALUE[`STL_RECIP_W-1:0];
        end
    endgenerate

    assign recip = entry[weight];

endmodule
