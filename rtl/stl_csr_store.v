// ============================================================================
// stl_csr_store.v : shadow slot, pool and source stores
// ============================================================================
`include "stl_defs.vh"

module stl_csr_store #(
    parameter SLOT_W = 12,
    parameter POOL_W = 8
) (
    input  wire                     clk,
    input  wire                     rst,

    // Initialization sweep
    input  wire                     sweep_en,
    output wire                     sweep_last,
    output reg                      csr_init_done,

    // Slot records
    input  wire                     slot_rd_en,
    input  wire [SLOT_W-1:0]        slot_rd_addr,
    output wire [POOL_W+76:0]       slot_rd_data,
    input  wire                     slot_wr_en,
    input  wire [SLOT_W-1:0]        slot_wr_addr,
    input  wire [POOL_W+76:0]       slot_wr_data,

    // Pool state, parameters and key settings, read at one address
    input  wire                     state_rd_en,
    input  wire [POOL_W-1:0]        state_rd_addr,
    output wire [SLOT_W+44:0]       state_rd_data,
    output wire [`STL_PREC_W-1:0]  param_rd_data,
    input  wire                     state_wr_en,
    input  wire [POOL_W-1:0]        state_wr_addr,
    input  wire [SLOT_W+44:0]       state_wr_data,
    input  wire                     param_wr_en,
    input  wire [POOL_W-1:0]        param_wr_addr,
    input  wire [`STL_PREC_W-1:0]  param_wr_data,

    // Source rows, eight sources of four entries each
    input  wire                     src_rd_en,
    input  wire [8:0]               src_rd_addr,
    output wire [32*`STL_CFGR_ENTRY_W-1:0] src_rd_data,
    input  wire                     src_wr_en,
    input  wire [8:0]               src_wr_addr,
    input  wire [32*`STL_CFGR_ENTRY_W-1:0] src_wr_data
);

    localparam SR_W         = POOL_W + 77;
    localparam PS_W         = SLOT_W + 45;
    localparam PP_W         = 50;
    localparam SRC_ROW_W    = 9;
    localparam SRC_ROW_BITS = 32 * `STL_CFGR_ENTRY_W;
    localparam SWEEP_W      = (SLOT_W > SRC_ROW_W) ? SLOT_W : SRC_ROW_W;

    // ------------------------------------------------------------------------
    // Initialization sweep
    // ------------------------------------------------------------------------
    reg [SWEEP_W-1:0] sweep_reg;

    assign sweep_last = (sweep_reg == {SWEEP_W{1'b1}});

    always @(posedge clk) begin
        if (rst) begin
            sweep_reg     <= {SWEEP_W{1'b0}};
            csr_init_done <= 1'b0;
        end else if (sweep_en) begin
            sweep_reg     <= sweep_reg + 1'b1;
            csr_init_done <= sweep_last;
        end
    end

    // ------------------------------------------------------------------------
    // RAMs
    // ------------------------------------------------------------------------
    stl_ram_1r1w #(
        .WIDTH  (SR_W),
        .ADDR_W (SLOT_W)
    ) u_slot_ram (
        .clk     (clk),
        .wr_en   (sweep_en || slot_wr_en),
        .wr_addr (sweep_en ? sweep_reg[SLOT_W-1:0] : slot_wr_addr),
        .wr_data (sweep_en ? {SR_W{1'b0}} : slot_wr_data),
        .rd_en   (slot_rd_en),
        .rd_addr (slot_rd_addr),
        .rd_data (slot_rd_data)
    );

    stl_ram_1r1w #(
        .WIDTH  (PS_W),
        .ADDR_W (POOL_W)
    ) u_state_ram (
        .clk     (clk),
        .wr_en   (sweep_en || state_wr_en),
        .wr_addr (sweep_en ? sweep_reg[POOL_W-1:0] : state_wr_addr),
        .wr_data (sweep_en ? {PS_W{1'b0}} : state_wr_data),
        .rd_en   (state_rd_en),
        .rd_addr (state_rd_addr),
        .rd_data (state_rd_data)
    );

    stl_ram_1r1w #(
        .WIDTH  (PP_W),
        .ADDR_W (POOL_W)
    ) u_param_ram (
        .clk     (clk),
        .wr_en   (sweep_en || param_wr_en),
        .wr_addr (sweep_en ? sweep_reg[POOL_W-1:0] : param_wr_addr),
        .wr_data (sweep_en ? {PP_W{1'b0}} : param_wr_data),
        .rd_en   (state_rd_en),
        .rd_addr (state_rd_addr),
        .rd_data (param_rd_data)
    );

    stl_ram_1r1w #(
        .WIDTH  (SRC_ROW_BITS),
        .ADDR_W (SRC_ROW_W)
    ) u_src_ram (
        .clk     (clk),
        .wr_en   (sweep_en || src_wr_en),
        .wr_addr (sweep_en ? sweep_reg[SRC_ROW_W-1:0] : src_wr_addr),
        .wr_data (sweep_en ? {SRC_ROW_BITS{1'b0}} : src_wr_data),
        .rd_en   (src_rd_en),
        .rd_addr (src_rd_addr),
        .rd_data (src_rd_data)
    );

endmodule
