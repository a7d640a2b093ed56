// ============================================================================
// stl_ram_read_first.v : RAM model returning old data on collision
// ============================================================================

// Same ports as stl_ram_1r1w. A read of the word written in the same clock
// returns the old word, as a register-file macro may, so the proof cannot
// lean on the behavioural model's write-through.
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

    reg [WIDTH-1:0] mem [0:DEPTH-1];

    always @(posedge clk) begin
        if (wr_en) begin
            mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
            rd_data <= mem[rd_addr];
        end
    end

endmodule
