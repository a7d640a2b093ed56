// ============================================================================
// stl_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================
`include "stl_defs.vh"

module stl_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter ADDR_W = 8,
    parameter DEPTH  = (1 << ADDR_W)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [WIDTH-1:0]  rd_data
);

    // --------------------------------------------------------------------
    // Storage
    // --------------------------------------------------------------------
    reg [WIDTH-1:0] mem [0:DEPTH-1];

    always @(posedge clk) begin
        if (wr_en) begin
            mem[wr_addr] <= wr_data;
        end
    end

    // A read of the address written in the same clock returns the new data,
    // so a writer is visible to every read issued from the next stage on.
    always @(posedge clk) begin
        if (rd_en) begin
            if (wr_en && (wr_addr == rd_addr)) begin
                rd_data <= wr_data;
            end else begin
                rd_data <= mem[rd_addr];
            end
        end
    end

endmodule
