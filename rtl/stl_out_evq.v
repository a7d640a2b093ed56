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
    input  wire                 ev2_valid,
    output wire                 ev2_ready,
    input  wire [`STL_EV_W-1:0] ev2_data,
    input  wire [`STL_EVENT_MASK_W-1:0] event_mask,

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
    wire [3:0] type2   = ev2_data[`STL_EV_TYPE];
    wire       keep0   = ev0_valid && !type0[3] && event_mask[type0[2:0]];
    wire       keep1   = ev1_valid && !type1[3] && event_mask[type1[2:0]];
    wire       on2     = !type2[3] && event_mask[type2[2:0]];

    // ------------------------------------------------------------------------
    // Third source
    // ------------------------------------------------------------------------
    // The third source waits while the other two fill both write places.
    // Its event is written behind theirs, which keeps a nearly full queue
    // from dropping one of theirs in its place. The ready ignores the third
    // event's own type, so no path runs from its data to its ready.
    assign ev2_ready = !(keep0 && keep1);

    wire       keep2   = ev2_valid && on2 && !(keep0 && keep1);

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

    wire                 first_valid  = keep0 || keep1 || keep2;
    wire [`STL_EV_W-1:0] first_data   = keep0 ? ev0_data :
                                        keep1 ? ev1_data : ev2_data;
    wire                 second_valid = keep0 && keep1 || (keep0 || keep1) && keep2;
    wire [`STL_EV_W-1:0] second_data  = (keep0 && keep1) ? ev1_data : ev2_data;

    // The output register counts against the 32 places of the queue, so a
    // half may be refused below its own depth.
    reg  [5:0]           level_reg;

    wire                 room_one     = level_reg < `STL_EV_FIFO_DEPTH;
    wire                 room_two     = level_reg < `STL_EV_FIFO_DEPTH - 1;
    wire                 first_write  = first_valid && room_one && half_ready[wr_sel_reg];
    wire                 second_write = second_valid && first_write && room_two &&
                                        half_ready[!wr_sel_reg];

    wire [1:0]           push;
    wire [`STL_EV_W-1:0] push_data [0:1];

    assign push[0]      = wr_sel_reg ? second_write : first_write;
    assign push[1]      = wr_sel_reg ? first_write  : second_write;
    assign push_data[0] = wr_sel_reg ? second_data  : first_data;
    assign push_data[1] = wr_sel_reg ? first_data   : second_data;

    // Head of the halves to the output register
    reg                  out_valid_reg;
    reg  [`STL_EV_W-1:0] out_data_reg;

    wire                 pop      = m_event_tvalid && m_event_tready;
    wire                 load     = half_valid[rd_sel_reg] && (!out_valid_reg || pop);
    wire [1:0]           pop_half = {load && rd_sel_reg, load && !rd_sel_reg};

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
            if (load) begin
                rd_sel_reg <= !rd_sel_reg;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            level_reg <= 6'd0;
        end else begin
            level_reg <= level_reg + {5'd0, first_write} + {5'd0, second_write} -
                         {5'd0, pop};
        end
    end

    // ------------------------------------------------------------------------
    // Output register
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            out_valid_reg <= 1'b0;
        end else if (load) begin
            out_valid_reg <= 1'b1;
        end else if (pop) begin
            out_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load) begin
            out_data_reg <= half_data[rd_sel_reg];
        end
    end

    // ------------------------------------------------------------------------
    // Output and drops
    // ------------------------------------------------------------------------
    assign m_event_tvalid = !rst && out_valid_reg;
    assign m_event_tdata  = out_data_reg;

    assign drop_count = {1'b0, first_valid && !first_write} +
                        {1'b0, second_valid && !second_write};
    assign level      = level_reg;

    wire unused_counts = &{1'b0, half_count[0], half_count[1]};

endmodule
