// ============================================================================
// stl_out_evq.v : event queue taking two events per clock
// ============================================================================
`include "stl_defs.vh"

module stl_out_evq (
    input  wire                 clk,
    input  wire                 rst,

    input  wire                 ev0_valid,
    input  wire [`STL_EV_W-1:0] ev0_data,
    input  wire                 ev1_valid,
    input  wire [`STL_EV_W-1:0] ev1_data,
    input  wire [5:0]           event_mask,

    output wire                 m_event_tvalid,
    input  wire                 m_event_tready,
    output wire [`STL_EV_W-1:0] m_event_tdata,

    output wire [1:0]           drop_count,
    output wire [5:0]           level
);

    localparam HALF_W = $clog2(`STL_EV_FIFO_DEPTH) - 1;

    // ------------------------------------------------------------------------
    // Type filter
    // ------------------------------------------------------------------------
    wire [3:0] type0   = ev0_data[`STL_EV_TYPE];
    wire [3:0] type1   = ev1_data[`STL_EV_TYPE];
    wire [7:0] type_on = {2'b00, event_mask};
    wire       keep0   = ev0_valid && !type0[3] && type_on[type0[2:0]];
    wire       keep1   = ev1_valid && !type1[3] && type_on[type1[2:0]];

    // ------------------------------------------------------------------------
    // Interleaved halves
    // ------------------------------------------------------------------------
    // Events alternate between two FIFOs of half the depth, so two can be
    // written in one clock. The half that takes the next event never holds
    // more than the other, so it is full only when the whole queue is.
    reg                  wr_sel_reg;
    reg                  rd_sel_reg;

    wire [1:0]           half_ready;
    wire [1:0]           half_valid;
    wire [`STL_EV_W-1:0] half_data  [0:1];
    wire [HALF_W:0]      half_count [0:1];

    wire                 first_valid  = keep0 || keep1;
    wire [`STL_EV_W-1:0] first_data   = keep0 ? ev0_data : ev1_data;
    wire                 second_valid = keep0 && keep1;

    wire                 first_write  = first_valid && half_ready[wr_sel_reg];
    wire                 second_write = second_valid && first_write &&
                                        half_ready[!wr_sel_reg];

    wire [1:0]           push;
    wire [`STL_EV_W-1:0] push_data [0:1];

    assign push[0]      = wr_sel_reg ? second_write : first_write;
    assign push[1]      = wr_sel_reg ? first_write  : second_write;
    assign push_data[0] = wr_sel_reg ? ev1_data     : first_data;
    assign push_data[1] = wr_sel_reg ? first_data   : ev1_data;

    wire                 pop      = m_event_tvalid && m_event_tready;
    wire [1:0]           pop_half = {pop && rd_sel_reg, pop && !rd_sel_reg};

    genvar half;
    generate
        for (half = 0; half < 2; half = half + 1) begin : g_half
            stl_fifo #(
                .WIDTH   (`STL_EV_W),
                .DEPTH_W (HALF_W)
            ) u_fifo (
                .clk     (clk),
                .rst     (rst),
                .s_valid (push[half]),
                .s_ready (half_ready[half]),
                .s_data  (push_data[half]),
                .m_valid (half_valid[half]),
                .m_ready (pop_half[half]),
                .m_data  (half_data[half]),
                .count   (half_count[half])
            );
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            wr_sel_reg <= 1'b0;
            rd_sel_reg <= 1'b0;
        end else begin
            if (first_write && !second_write) begin
                wr_sel_reg <= !wr_sel_reg;
            end
            if (pop) begin
                rd_sel_reg <= !rd_sel_reg;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Output and drops
    // ------------------------------------------------------------------------
    assign m_event_tvalid = !rst && half_valid[rd_sel_reg];
    assign m_event_tdata  = half_data[rd_sel_reg];

    assign drop_count = {1'b0, first_valid && !first_write} +
                        {1'b0, second_valid && !second_write};
    assign level      = {1'b0, half_count[0]} + {1'b0, half_count[1]};

endmodule
