// ============================================================================
// stl_conn_store.v : count, limit and ramp rows of the connection unit
// ============================================================================
`include "stl_defs.vh"

// Every row holds a pair of slots {2k + 1, 2k}. Each count bank has one
// writer and a copy for each of its four readers (the three update lanes and
// the shared lane), the limit rows a copy for each of five readers (the
// lanes and the configuration stage), the ramp rows two copies (the shared
// lane and the configuration stage).
module stl_conn_store #(
    parameter SLOT_W = 12,
    parameter CNT_W  = `STL_CONN_CNT_W,
    parameter LIM_W  = `STL_CONN_LIM_W
) (
    input  wire                                clk,

    // Count banks
    input  wire [2:0]                          bank_wr_en,
    input  wire [3*(SLOT_W-1)-1:0]             bank_wr_row,
    input  wire [3*2*CNT_W-1:0]                bank_wr_data,
    input  wire [3:0]                          bank_rd_en,
    input  wire [4*(SLOT_W-1)-1:0]             bank_rd_row,
    output wire [4*3*2*CNT_W-1:0]              bank_rd_data,

    // Limit rows
    input  wire                                limit_wr_en,
    input  wire [SLOT_W-2:0]                   limit_wr_row,
    input  wire [4*LIM_W-1:0]                  limit_wr_data,
    input  wire [4:0]                          limit_rd_en,
    input  wire [5*(SLOT_W-1)-1:0]             limit_rd_row,
    output wire [5*4*LIM_W-1:0]                limit_rd_data,

    // Ramp rows
    input  wire                                ramp_wr_en,
    input  wire [SLOT_W-2:0]                   ramp_wr_row,
    input  wire [2*`STL_CONN_RR_W-1:0]         ramp_wr_data,
    input  wire [1:0]                          ramp_rd_en,
    input  wire [2*(SLOT_W-1)-1:0]             ramp_rd_row,
    output wire [2*2*`STL_CONN_RR_W-1:0]       ramp_rd_data
);

    localparam ROW_W    = SLOT_W - 1;
    localparam COUNT_RW = 2 * CNT_W;
    localparam LIMIT_RW = 4 * LIM_W;
    localparam RAMP_RW  = 2 * `STL_CONN_RR_W;

    genvar bank;
    genvar reader;
    generate
        // --------------------------------------------------------------------
        // Count banks, one copy per reader
        // --------------------------------------------------------------------
        for (bank = 0; bank < 3; bank = bank + 1) begin : g_bank
            for (reader = 0; reader < 4; reader = reader + 1) begin : g_reader
                stl_ram_1r1w #(
                    .WIDTH  (COUNT_RW),
                    .ADDR_W (ROW_W)
                ) u_ram (
                    .clk     (clk),
                    .wr_en   (bank_wr_en[bank]),
                    .wr_addr (bank_wr_row[bank*ROW_W +: ROW_W]),
                    .wr_data (bank_wr_data[bank*COUNT_RW +: COUNT_RW]),
                    .rd_en   (bank_rd_en[reader]),
                    .rd_addr (bank_rd_row[reader*ROW_W +: ROW_W]),
                    .rd_data (bank_rd_data[(reader*3 + bank)*COUNT_RW +: COUNT_RW])
                );
            end
        end

        // --------------------------------------------------------------------
        // Limit rows
        // --------------------------------------------------------------------
        for (reader = 0; reader < 5; reader = reader + 1) begin : g_limit
            stl_ram_1r1w #(
                .WIDTH  (LIMIT_RW),
                .ADDR_W (ROW_W)
            ) u_ram (
                .clk     (clk),
                .wr_en   (limit_wr_en),
                .wr_addr (limit_wr_row),
                .wr_data (limit_wr_data),
                .rd_en   (limit_rd_en[reader]),
                .rd_addr (limit_rd_row[reader*ROW_W +: ROW_W]),
                .rd_data (limit_rd_data[reader*LIMIT_RW +: LIMIT_RW])
            );
        end

        // --------------------------------------------------------------------
        // Ramp rows
        // --------------------------------------------------------------------
        for (reader = 0; reader < 2; reader = reader + 1) begin : g_ramp
            stl_ram_1r1w #(
                .WIDTH  (RAMP_RW),
                .ADDR_W (ROW_W)
            ) u_ram (
                .clk     (clk),
                .wr_en   (ramp_wr_en),
                .wr_addr (ramp_wr_row),
                .wr_data (ramp_wr_data),
                .rd_en   (ramp_rd_en[reader]),
                .rd_addr (ramp_rd_row[reader*ROW_W +: ROW_W]),
                .rd_data (ramp_rd_data[reader*RAMP_RW +: RAMP_RW])
            );
        end
    endgenerate

endmodule
