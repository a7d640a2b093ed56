// ============================================================================
// stl_ram_pair.v : RAM wrapper in macro and model form, side by side
// ============================================================================

module stl_ram_pair #(
    parameter WIDTH  = 94,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0]  macro_rd_data,
    output wire [WIDTH-1:0]  model_rd_data
);

    stl_ram_1r1w #(
        .WIDTH      (WIDTH),
        .ADDR_W     (ADDR_W),
        .USE_MACROS (1)
    ) u_macro (
        .clk     (clk),
        .wr_en   (wr_en),
        .wr_addr (wr_addr),
        .wr_data (wr_data),
        .rd_en   (rd_en),
        .rd_addr (rd_addr),
        .rd_data (macro_rd_data)
    );

    stl_ram_1r1w #(
        .WIDTH      (WIDTH),
        .ADDR_W     (ADDR_W),
        .USE_MACROS (0)
    ) u_model (
        .clk     (clk),
        .wr_en   (wr_en),
        .wr_addr (wr_addr),
        .wr_data (wr_data),
        .rd_en   (rd_en),
        .rd_addr (rd_addr),
        .rd_data (model_rd_data)
    );

endmodule
