// ============================================================================
// stl_out_cbank.v : two-bank read-modify-write counter RAM
// ============================================================================
`include "stl_defs.vh"

module stl_out_cbank #(
    parameter ADDR_W = 12,
    parameter FIELDS = 2
) (
    input  wire                          clk,
    input  wire                          rst,

    input  wire                          upd_valid,
    input  wire                          upd_bank,
    input  wire [ADDR_W-1:0]             upd_addr,
    input  wire [FIELDS-1:0]             upd_inc,

    input  wire [1:0]                    clr_en,
    input  wire [ADDR_W-1:0]             clr_addr,

    input  wire                          host_rd_en,
    input  wire                          host_rd_bank,
    input  wire [ADDR_W-1:0]             host_rd_addr,
    output wire                          host_rd_ready,
    output wire [FIELDS*`STL_CNT_W-1:0]  host_rd_data
);

    localparam CNT_W = `STL_CNT_W;
    localparam ROW_W = FIELDS * CNT_W;

    // ------------------------------------------------------------------------
    // Read ports
    // ------------------------------------------------------------------------
    // Updates read the active bank and the host reads the frozen one. They
    // meet only in the clock after a swap, and the host read then waits.
    wire [1:0]        rd_en;
    wire [ADDR_W-1:0] rd_addr [0:1];
    wire [ROW_W-1:0]  rd_data [0:1];
    wire [1:0]        wr_en;
    wire [ADDR_W-1:0] wr_addr [0:1];
    wire [ROW_W-1:0]  wr_data [0:1];

    assign host_rd_ready = !(upd_valid && (upd_bank == host_rd_bank));

    // ------------------------------------------------------------------------
    // C1 and C2 stages
    // ------------------------------------------------------------------------
    reg              c1_valid_reg;
    reg              c1_bank_reg;
    reg [ADDR_W-1:0] c1_addr_reg;
    reg [FIELDS-1:0] c1_inc_reg;
    reg              host_bank_reg;

    reg              c2_valid_reg;
    reg              c2_bank_reg;
    reg [ADDR_W-1:0] c2_addr_reg;
    reg [FIELDS-1:0] c2_inc_reg;
    reg              c2_forward_reg;
    reg [ROW_W-1:0]  c2_old_reg;
    reg [ROW_W-1:0]  last_sum_reg;

    wire [ROW_W-1:0] c1_data = c1_bank_reg ? rd_data[1] : rd_data[0];
    wire [ROW_W-1:0] c2_old  = c2_forward_reg ? last_sum_reg : c2_old_reg;
    wire [ROW_W-1:0] c2_sum;

    always @(posedge clk) begin
        if (rst) begin
            c1_valid_reg <= 1'b0;
            c2_valid_reg <= 1'b0;
        end else begin
            c1_valid_reg <= upd_valid;
            c2_valid_reg <= c1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (upd_valid) begin
            c1_bank_reg <= upd_bank;
            c1_addr_reg <= upd_addr;
            c1_inc_reg  <= upd_inc;
        end
        if (host_rd_en && host_rd_ready) begin
            host_bank_reg <= host_rd_bank;
        end
        if (c1_valid_reg) begin
            c2_bank_reg    <= c1_bank_reg;
            c2_addr_reg    <= c1_addr_reg;
            c2_inc_reg     <= c1_inc_reg;
            c2_old_reg     <= c1_data;
            c2_forward_reg <= c2_valid_reg && (c2_bank_reg == c1_bank_reg) &&
                              (c2_addr_reg == c1_addr_reg);
        end
        if (c2_valid_reg) begin
            last_sum_reg <= c2_sum;
        end
    end

    // ------------------------------------------------------------------------
    // Saturating increments
    // ------------------------------------------------------------------------
    genvar field;
    generate
        for (field = 0; field < FIELDS; field = field + 1) begin : g_field
            wire [CNT_W-1:0] old = c2_old[field * CNT_W +: CNT_W];

            assign c2_sum[field * CNT_W +: CNT_W] =
                (c2_inc_reg[field] && !(&old)) ? old + 1'b1 : old;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Banks
    // ------------------------------------------------------------------------
    genvar bank;
    generate
        for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
            wire upd_read  = upd_valid && (upd_bank == bank);
            wire host_read = host_rd_en && (host_rd_bank == bank) && host_rd_ready;
            wire upd_write = c2_valid_reg && (c2_bank_reg == bank);

            assign rd_en[bank]   = upd_read || host_read;
            assign rd_addr[bank] = upd_read ? upd_addr : host_rd_addr;
            assign wr_en[bank]   = upd_write || clr_en[bank];
            assign wr_addr[bank] = upd_write ? c2_addr_reg : clr_addr;
            assign wr_data[bank] = upd_write ? c2_sum : {ROW_W{1'b0}};

            stl_ram_1r1w #(
                .WIDTH  (ROW_W),
                .ADDR_W (ADDR_W)
            ) u_ram (
                .clk     (clk),
                .wr_en   (wr_en[bank]),
                .wr_addr (wr_addr[bank]),
                .wr_data (wr_data[bank]),
                .rd_en   (rd_en[bank]),
                .rd_addr (rd_addr[bank]),
                .rd_data (rd_data[bank])
            );
        end
    endgenerate

    assign host_rd_data = host_bank_reg ? rd_data[1] : rd_data[0];

endmodule
