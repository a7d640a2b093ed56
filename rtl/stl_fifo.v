// ============================================================================
// stl_fifo.v : synchronous first-word-fall-through FIFO
// ============================================================================
`include "stl_defs.vh"

module stl_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH_W = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [DEPTH_W:0] count
);

    localparam DEPTH = (1 << DEPTH_W);

    // --------------------------------------------------------------------
    // Pointers and storage
    // --------------------------------------------------------------------
    reg [WIDTH-1:0]   mem [0:DEPTH-1];
    reg [DEPTH_W:0]   wr_ptr_reg;
    reg [DEPTH_W:0]   rd_ptr_reg;

    wire              full  = (wr_ptr_reg[DEPTH_W] != rd_ptr_reg[DEPTH_W]) &&
                            (wr_ptr_reg[DEPTH_W-1:0] == rd_ptr_reg[DEPTH_W-1:0]);
    wire              empty = (wr_ptr_reg == rd_ptr_reg);
    wire              push  = s_valid && !full;
    wire              pop   = m_ready && !empty;

    assign s_ready = !full && !rst;
    assign m_valid = !empty;
    assign m_data  = mem[rd_ptr_reg[DEPTH_W-1:0]];
    assign count   = wr_ptr_reg - rd_ptr_reg;

    always @(posedge clk) begin
        if (push) begin
            mem[wr_ptr_reg[DEPTH_W-1:0]] <= s_data;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            wr_ptr_reg <= {(DEPTH_W + 1){1'b0}};
            rd_ptr_reg <= {(DEPTH_W + 1){1'b0}};
        end else begin
            if (push) begin
                wr_ptr_reg <= wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= rd_ptr_reg + 1'b1;
            end
        end
    end

endmodule
