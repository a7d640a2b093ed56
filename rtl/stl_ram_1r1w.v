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

    // Narrow words are packed side by side into one macro word and written
    // under the bit mask. Packing stops once a single row holds the array.
    function integer lane_bits;
        input integer width;
        input integer addr_w;
        integer k;
        begin
            k = 0;
            while ((width << (k + 1)) <= MACRO_BITS && MACRO_ADDR_W + k + 1 <= addr_w) begin
                k = k + 1;
            end
            lane_bits = k;
        end
    endfunction

    localparam LANE_W    = lane_bits(WIDTH, ADDR_W);
    localparam LANES     = 1 << LANE_W;
    localparam LINE_W    = WIDTH * LANES;
    localparam COLUMNS   = (LINE_W + MACRO_BITS - 1) / MACRO_BITS;
    localparam ROW_WORDS = LANES << MACRO_ADDR_W;
    localparam ROWS      = (DEPTH + ROW_WORDS - 1) / ROW_WORDS;
    localparam ROW_W     = (ADDR_W > LANE_W + MACRO_ADDR_W) ? ADDR_W - LANE_W - MACRO_ADDR_W : 0;
    localparam WORD_W    = (ADDR_W - LANE_W < MACRO_ADDR_W) ? ADDR_W - LANE_W : MACRO_ADDR_W;
    localparam PAD_W     = COLUMNS * MACRO_BITS - LINE_W;

    generate
        if (USE_MACROS != 0 && WIDTH * DEPTH > MAX_FLOP_BITS) begin : g_macro

            // ----------------------------------------------------------------
            // Address split {row, word, lane}
            // ----------------------------------------------------------------
            wire [MACRO_ADDR_W-1:0] wr_word;
            wire [MACRO_ADDR_W-1:0] rd_word;
            wire [LANES-1:0]        wr_lane_hot;
            wire [LANES-1:0]        rd_lane_hot;
            wire [ROWS-1:0]         wr_row_hot;
            wire [ROWS-1:0]         rd_row_hot;

            if (WORD_W < MACRO_ADDR_W) begin : g_short_word
                assign wr_word = {{(MACRO_ADDR_W - WORD_W){1'b0}}, wr_addr[LANE_W +: WORD_W]};
                assign rd_word = {{(MACRO_ADDR_W - WORD_W){1'b0}}, rd_addr[LANE_W +: WORD_W]};
            end else begin : g_full_word
                assign wr_word = wr_addr[LANE_W +: MACRO_ADDR_W];
                assign rd_word = rd_addr[LANE_W +: MACRO_ADDR_W];
            end

            if (LANE_W > 0) begin : g_lanes
                genvar lane;
                for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                    localparam [LANE_W-1:0] LANE = lane;

                    assign wr_lane_hot[lane] = (wr_addr[LANE_W-1:0] == LANE);
                    assign rd_lane_hot[lane] = (rd_addr[LANE_W-1:0] == LANE);
                end
            end else begin : g_one_lane
                assign wr_lane_hot = 1'b1;
                assign rd_lane_hot = 1'b1;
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
            // Write line and bit mask
            // ----------------------------------------------------------------
            wire [COLUMNS*MACRO_BITS-1:0] line_data;
            wire [COLUMNS*MACRO_BITS-1:0] line_mask;

            genvar bit_index;
            for (bit_index = 0; bit_index < LINE_W; bit_index = bit_index + 1) begin : g_line_bit
                assign line_data[bit_index] = wr_data[bit_index % WIDTH];
                assign line_mask[bit_index] = wr_lane_hot[bit_index / WIDTH];
            end

            if (PAD_W > 0) begin : g_pad
                assign line_data[COLUMNS*MACRO_BITS-1 -: PAD_W] = {PAD_W{1'b0}};
                assign line_mask[COLUMNS*MACRO_BITS-1 -: PAD_W] = {PAD_W{1'b0}};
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
                        .wmask_in  (line_mask[column*MACRO_BITS +: MACRO_BITS])
                    );
                end
            end

            // ----------------------------------------------------------------
            // Read select and bypass
            // ----------------------------------------------------------------
            // The macro does not define a read of the word written at the same
            // edge, so such a read takes the write data from a bypass register.
            // A hit clears every row select, which lets the bypass join the
            // final OR instead of adding a mux level after the macros. A write
            // to another lane of the macro word being read needs no bypass,
            // because the read lane lies outside the write mask.
            wire bypass_hit = wr_en && (wr_addr == rd_addr);

            reg [ROWS-1:0]  row_select_reg;
            reg [LANES-1:0] lane_select_reg;
            reg             bypass_reg;
            reg [WIDTH-1:0] bypass_data_reg;

            always @(posedge clk) begin
                if (rd_en) begin
                    row_select_reg  <= bypass_hit ? {ROWS{1'b0}} : rd_row_hot;
                    lane_select_reg <= rd_lane_hot;
                    bypass_reg      <= bypass_hit;
                end
                if (rd_en && bypass_hit) begin
                    bypass_data_reg <= wr_data;
                end
            end

            reg [COLUMNS*MACRO_BITS-1:0] line_read;
            reg [WIDTH-1:0]              word_read;
            integer                      row_scan;
            integer                      lane_scan;

            always @(*) begin
                line_read = {(COLUMNS*MACRO_BITS){1'b0}};
                for (row_scan = 0; row_scan < ROWS; row_scan = row_scan + 1) begin
                    line_read = line_read |
                                (macro_data[row_scan*COLUMNS*MACRO_BITS +: COLUMNS*MACRO_BITS] &
                                 {(COLUMNS*MACRO_BITS){row_select_reg[row_scan]}});
                end

                word_read = bypass_data_reg & {WIDTH{bypass_reg}};
                for (lane_scan = 0; lane_scan < LANES; lane_scan = lane_scan + 1) begin
                    word_read = word_read |
                                (line_read[lane_scan*WIDTH +: WIDTH] & {WIDTH{lane_select_reg[lane_scan]}});
                end
            end

            assign rd_data = word_read;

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
