// ============================================================================
// fakeregfile_128x64.v : simulation model of the 128x64 register file
// ============================================================================

module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [6:0]  raddr_in,
    input  wire [6:0]  waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

    localparam WORDS = 128;

    reg [63:0] mem [0:WORDS-1];

    // ------------------------------------------------------------------------
    // Write under the bit mask
    // ------------------------------------------------------------------------
    always @(posedge wclk) begin
        if (wen_in) begin
            mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
        end
    end

    // ------------------------------------------------------------------------
    // Registered read
    // ------------------------------------------------------------------------
    // The Liberty file promises read data only in the clock after a read, so
    // the output turns X after a clock without one. A read of the word written
    // at the same edge returns X in the bits under the write mask, because the
    // macro gives no order between the two ports.
    always @(posedge rclk) begin
        if (!ren_in) begin
            rdata_out <= {64{1'bx}};
        end else if (wen_in && (waddr_in == raddr_in)) begin
            rdata_out <= (mem[raddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
        end else begin
            rdata_out <= mem[raddr_in];
        end
    end

endmodule
