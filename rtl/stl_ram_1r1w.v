// ============================================================================
// stl_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================
`include "stl_defs.vh"

module stl_ram_1r1w #(
    parameter WIDTH      = 32,
    parameter ADDR_W     = 8,
    parameter DEPTH      = (1 << ADDR_W),
`ifdef STL_RAM_MACROS
    parameter USE_MACROS = 1
`else
    parameter USE_MACROS = 0
`endif
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0]  rd_data
);

    // Arrays up to this size stay in registers
    localparam MAX_FLOP_BITS = 4096;

    // fakeregfile_128x64
    localparam MACRO_ADDR_W = 7;
    localparam MACRO_BITS   = 64;

    // Every array word takes one whole macro word
    localparam COLUMNS   = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam ROWS      = (DEPTH + (1 << MACRO_ADDR_W) - 1) >> MACRO_ADDR_W;
    localparam ROW_W     = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 0;
    localparam WORD_W    = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
    localparam PAD_W     = COLUMNS * MACRO_BITS - WIDTH;

    generate
        if (USE_MACROS != 0 && WIDTH * DEPTH > MAX_FLOP_BITS) begin : g_macro

            // ----------------------------------------------------------------
            // Address split {row, word}
            // ----------------------------------------------------------------
            wire [MACRO_ADDR_W-1:0] wr_word;
            wire [MACRO_ADDR_W-1:0] rd_word;
            wire [ROWS-1:0]         wr_row_hot;
            wire [ROWS-1:0]         rd_row_hot;

            if (WORD_W < MACRO_ADDR_W) begin : g_short_word
                assign wr_word = {{(MACRO_ADDR_W - WORD_W){1'b0}}, wr_addr[WORD_W-1:0]};
                assign rd_word = {{(MACRO_ADDR_W - WORD_W){1'b0}}, rd_addr[WORD_W-1:0]};
            end else begin : g_full_word
                assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
                assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
            end

            if (ROW_W > 0) begin : g_rows
                genvar row;
                for (row = 0; row < ROWS; row = row + 1) begin : g_row
                    localparam [ROW_W-1:0] ROW = row;

                    assign wr_row_hot[row] = (wr_addr[ADDR_W-1 -: ROW_W] == ROW);
                    assign rd_row_hot[row] = (rd_addr[ADDR_W-1 -: ROW_W] == ROW);
                end
            end else begin : g_one_row
                assign wr_row_hot = 1'b1;
                assign rd_row_hot = 1'b1;
            end

            // ----------------------------------------------------------------
            // Write line
            // ----------------------------------------------------------------
            // Every write covers whole macro words under a full mask, pad bits
            // included, so no stored bit depends on how the macro treats the
            // mask or a write beside a read of the same word.
            wire [COLUMNS*MACRO_BITS-1:0] line_data;

            if (PAD_W > 0) begin : g_pad
                assign line_data = {{PAD_W{1'b0}}, wr_data};
            end else begin : g_no_pad
                assign line_data = wr_data;
            end

            // ----------------------------------------------------------------
            // Macro array
            // ----------------------------------------------------------------
            wire [ROWS*COLUMNS*MACRO_BITS-1:0] macro_data;

            genvar row_index;
            genvar column;
            for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_macro_row
                for (column = 0; column < COLUMNS; column = column + 1) begin : g_macro_column
                    fakeregfile_128x64 u_regfile (
                        .rdata_out (macro_data[(row_index*COLUMNS + column)*MACRO_BITS +: MACRO_BITS]),
                        .rclk      (clk),
                        .wclk      (clk),
                        .ren_in    (rd_en && rd_row_hot[row_index]),
                        .wen_in    (wr_en && wr_row_hot[row_index]),
                        .raddr_in  (rd_word),
                        .waddr_in  (wr_word),
                        .wdata_in  (line_data[column*MACRO_BITS +: MACRO_BITS]),
                        .wmask_in  ({MACRO_BITS{1'b1}})
                    );
                end
            end

            // ----------------------------------------------------------------
            // Read select, bypass and hold
            // ----------------------------------------------------------------
            // The macro does not define a read of the word written at the same
            // edge, so such a read takes the write data from a bypass register.
            // A hit clears every row select, which lets the bypass join the
            // final OR instead of adding a mux level after the macros.
            wire bypass_hit = wr_en && (wr_addr == rd_addr);

            reg [ROWS-1:0]  row_select_reg;
            reg             bypass_reg;
            reg [WIDTH-1:0] bypass_data_reg;
            reg             read_done_reg;
            reg [WIDTH-1:0] hold_data_reg;

            always @(posedge clk) begin
                if (rd_en) begin
                    row_select_reg <= bypass_hit ? {ROWS{1'b0}} : rd_row_hot;
                    bypass_reg     <= bypass_hit;
                end
                if (rd_en && bypass_hit) begin
                    bypass_data_reg <= wr_data;
                end
            end

            reg [WIDTH-1:0] word_read;
            integer         row_scan;

            always @(*) begin
                word_read = bypass_data_reg & {WIDTH{bypass_reg}};
                for (row_scan = 0; row_scan < ROWS; row_scan = row_scan + 1) begin
                    word_read = word_read |
                                (macro_data[row_scan*COLUMNS*MACRO_BITS +: WIDTH] &
                                 {WIDTH{row_select_reg[row_scan]}});
                end
            end

            // The macro output is used only in the clock after a read. The
            // word is captured here for later clocks, because the macro does
            // not promise to hold it while ren_in is low.
            always @(posedge clk) begin
                read_done_reg <= rd_en;
                if (read_done_reg) begin
                    hold_data_reg <= word_read;
                end
            end

            assign rd_data = read_done_reg ? word_read : hold_data_reg;

        end else begin : g_model

            // ----------------------------------------------------------------
            // Behavioural array
            // ----------------------------------------------------------------
            reg [WIDTH-1:0] mem [0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= wr_data;
                end
            end

            // A read of the address written in the same clock returns the new
            // data, so a writer is visible to every read issued from the next
            // stage on.
            always @(posedge clk) begin
                if (rd_en) begin
                    if (wr_en && (wr_addr == rd_addr)) begin
                        rd_data_reg <= wr_data;
                    end else begin
                        rd_data_reg <= mem[rd_addr];
                    end
                end
            end

            assign rd_data = rd_data_reg;

        end
    endgenerate

endmodule
