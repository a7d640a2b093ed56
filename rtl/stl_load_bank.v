// ============================================================================
// stl_load_bank.v : sampler-side member state of one bank
// ============================================================================
`include "stl_defs.vh"

module stl_load_bank #(
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    parameter ROW_W      = `STL_DEF_SLOT_W - `STL_BANK_W
) (
    input  wire                        clk,

    // Sampler reads
    input  wire                        list_rd_en,
    input  wire                        list_rd_copy,
    input  wire [ROW_W-1:0]            list_rd_row,
    output wire [ROW_W-1:0]            list_rd_data,
    input  wire                        state_rd_en,
    input  wire                        state_rd_copy,
    input  wire [ROW_W-1:0]            state_rd_row,
    output wire [`STL_LOAD_W-1:0]      state_rd_load,
    output wire [`STL_LOAD_W-1:0]      state_rd_ecn,
    output wire [`STL_PEND_W-1:0]      state_rd_pend,
    output wire [`STL_WEIGHT_W-1:0]    state_rd_weight,
    input  wire [(1<<ROW_W)-1:0]       pend_zero0,
    input  wire [(1<<ROW_W)-1:0]       pend_zero1,
    input  wire [(1<<ROW_W)-1:0]       load_zero,

    // Writes
    input  wire                        list_wr_en,
    input  wire [ROW_W:0]              list_wr_addr,
    input  wire [ROW_W-1:0]            list_wr_data,
    input  wire                        pub_wr_en,
    input  wire [ROW_W-1:0]            pub_wr_row,
    input  wire [`STL_LOAD_W-1:0]      pub_wr_load,
    input  wire [`STL_LOAD_W-1:0]      pub_wr_ecn,
    input  wire                        pend_wr_en,
    input  wire [ROW_W-1:0]            pend_wr_row,
    input  wire [`STL_PEND_ROW_W-1:0]  pend_wr_data,
    input  wire                        weight_wr_en,
    input  wire [ROW_W:0]              weight_wr_addr,
    input  wire [`STL_WEIGHT_W-1:0]    weight_wr_data
);

    // ------------------------------------------------------------------------
    // Member lists, one half per configuration copy
    // ------------------------------------------------------------------------
    stl_ram_1r1w #(
        .WIDTH  (ROW_W),
        .ADDR_W (ROW_W + 1)
    ) u_list (
        .clk     (clk),
        .wr_en   (list_wr_en),
        .wr_addr (list_wr_addr),
        .wr_data (list_wr_data),
        .rd_en   (list_rd_en),
        .rd_addr ({list_rd_copy, list_rd_row}),
        .rd_data (list_rd_data)
    );

    // ------------------------------------------------------------------------
    // Published depth and ECN loads
    // ------------------------------------------------------------------------
    // One zero flag covers both values of a slot reset by MEMBER_ADD
    wire [2*`STL_LOAD_W-1:0] pub_data;
    reg                      load_zero_reg;

    stl_ram_1r1w #(
        .WIDTH  (2 * `STL_LOAD_W),
        .ADDR_W (ROW_W)
    ) u_pub (
        .clk     (clk),
        .wr_en   (pub_wr_en),
        .wr_addr (pub_wr_row),
        .wr_data ({pub_wr_ecn, pub_wr_load}),
        .rd_en   (state_rd_en),
        .rd_addr (state_rd_row),
        .rd_data (pub_data)
    );

    wire [`STL_LOAD_W-1:0] load_data = pub_data[0 +: `STL_LOAD_W];
    wire [`STL_LOAD_W-1:0] ecn_data  = pub_data[`STL_LOAD_W +: `STL_LOAD_W];

    always @(posedge clk) begin
        if (state_rd_en) begin
            load_zero_reg <= load_zero[state_rd_row];
        end
    end

    assign state_rd_load = load_zero_reg ? {`STL_LOAD_W{1'b0}} : load_data;
    assign state_rd_ecn  = load_zero_reg ? {`STL_LOAD_W{1'b0}} : ecn_data;

    // ------------------------------------------------------------------------
    // Pending generations
    // ------------------------------------------------------------------------
    wire [`STL_PEND_ROW_W-1:0] pend_data;
    reg                        zero0_reg;
    reg                        zero1_reg;

    stl_ram_1r1w #(
        .WIDTH  (`STL_PEND_ROW_W),
        .ADDR_W (ROW_W)
    ) u_pend (
        .clk     (clk),
        .wr_en   (pend_wr_en),
        .wr_addr (pend_wr_row),
        .wr_data (pend_wr_data),
        .rd_en   (state_rd_en),
        .rd_addr (state_rd_row),
        .rd_data (pend_data)
    );

    // The half flags are sampled with the read, so a half emptied by a
    // retire reads zero until the next increment rewrites the row.
    always @(posedge clk) begin
        if (state_rd_en) begin
            zero0_reg <= pend_zero0[state_rd_row];
            zero1_reg <= pend_zero1[state_rd_row];
        end
    end

    wire [`STL_PEND_W-1:0] pend_half0 = zero0_reg ? {`STL_PEND_W{1'b0}} : pend_data[0 +: `STL_PEND_W];
    wire [`STL_PEND_W-1:0] pend_half1 = zero1_reg ? {`STL_PEND_W{1'b0}} : pend_data[`STL_PEND_W +: `STL_PEND_W];
    wire [`STL_PEND_W:0]   pend_total = {1'b0, pend_half0} + {1'b0, pend_half1};

    assign state_rd_pend = pend_total[`STL_PEND_W] ? {`STL_PEND_W{1'b1}} : pend_total[`STL_PEND_W-1:0];

    // ------------------------------------------------------------------------
    // Weights, one half per configuration copy
    // ------------------------------------------------------------------------
    generate
        if (HAS_WEIGHT != 0) begin : g_weight
            stl_ram_1r1w #(
                .WIDTH  (`STL_WEIGHT_W),
                .ADDR_W (ROW_W + 1)
            ) u_weight (
                .clk     (clk),
                .wr_en   (weight_wr_en),
                .wr_addr (weight_wr_addr),
                .wr_data (weight_wr_data),
                .rd_en   (state_rd_en),
                .rd_addr ({state_rd_copy, state_rd_row}),
                .rd_data (state_rd_weight)
            );
        end else begin : g_no_weight
            wire unused_weight = &{1'b0, state_rd_copy, weight_wr_en,
                                   weight_wr_addr, weight_wr_data};
            assign state_rd_weight = {{(`STL_WEIGHT_W-1){1'b0}}, 1'b1};
        end
    endgenerate

endmodule
