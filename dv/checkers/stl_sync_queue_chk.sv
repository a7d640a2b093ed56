// ============================================================================
// stl_sync_queue_chk.sv : assertions of the sync record queue
// ============================================================================
`include "stl_defs.vh"

module stl_sync_queue_chk #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               flush,
    input  logic                               in_valid,
    input  logic [`STL_SQ_LANES-1:0]           in_mask,
    input  logic [BKT_W-1:0]                   in_bkt_a,
    input  logic [BKT_W-1:0]                   in_bkt_b,
    input  logic [`STL_STASH_W-1:0]            in_stash,
    input  logic [`STL_SQ_LANES*`STL_SF_W-1:0] in_state,
    input  logic                               enqueue,
    input  logic                               drop,
    input  logic [3:0]                         drop_count,
    input  logic [`STL_SQ_LANES-1:0]           lane_full,
    input  logic                               mask_push,
    input  logic                               mask_ready,
    input  logic                               stage_push,
    input  logic                               stage_ready,
    input  logic                               head_valid,
    input  logic                               head_pop,
    input  logic [1:0]                         head_item,
    input  logic [95:0]                        head_fields
);

    localparam int LANES = `STL_SQ_LANES;
    localparam int SF_W  = `STL_SF_W;
    localparam int DEPTH = 1 << `STL_SQ_DEPTH_W;

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // ------------------------------------------------------------------------
    // Reference of the records in the queue
    // ------------------------------------------------------------------------
    // Record bits 127:32 of a DATA record, built from the operation
    typedef logic [95:0] record_t;

    function automatic record_t data_fields(input int lane, input logic [BKT_W-1:0] index,
                                            input logic [SF_W-1:0] state);
        logic [127:0] record = '0;
        logic         on     = state[`STL_SF_VALID];
        record[`STL_SR_LOC_STASH] = lane == LANES - 1;
        record[`STL_SR_LOC_SUB]   = lane >= 4 && lane < LANES - 1;
        record[`STL_SR_LOC_WAY]   = lane < LANES - 1 ? 2'(lane % 4) : 2'd0;
        record[`STL_SR_LOC_INDEX] = 13'(index);
        record[`STL_SR_VALID]     = on;
        if (on) begin
            record[`STL_SR_CLOSING] = state[`STL_SF_CLOSING];
            record[`STL_SR_MEMBER]  = state[`STL_SF_MEMBER];
            record[`STL_SR_FP]      = state[`STL_SF_FP];
        end
        return record[127:32];
    endfunction

    record_t     expected[$];
    int unsigned offered;
    int unsigned dropped;
    int unsigned sent;
    logic        order_ok;

    function automatic int unsigned ones(input logic [LANES-1:0] mask);
        int unsigned count = 0;
        for (int i = 0; i < LANES; i++) begin
            count += mask[i];
        end
        return count;
    endfunction

    always_ff @(posedge clk) begin
        if (rst || flush) begin
            expected.delete();
            offered  <= 0;
            dropped  <= 0;
            sent     <= 0;
            order_ok <= 1'b1;
        end else begin
            if (head_pop && head_item == 2'd0) begin
                record_t front;
                front = expected.size() > 0 ? expected.pop_front() : '1;
                order_ok <= front == head_fields;
                sent <= sent + 1;
            end else begin
                order_ok <= 1'b1;
            end
            if (enqueue) begin
                for (int lane = 0; lane < LANES; lane++) begin
                    if (in_mask[lane]) begin
                        expected.push_back(data_fields(lane,
                                                       lane == LANES - 1 ? BKT_W'(in_stash) :
                                                       lane >= 4 ? in_bkt_b : in_bkt_a,
                                                       in_state[lane*SF_W +: SF_W]));
                    end
                end
            end
            if (in_valid) begin
                offered <= offered + ones(in_mask);
            end
            dropped <= dropped + drop_count;
        end
    end

    // ------------------------------------------------------------------------
    // Queue rules
    // ------------------------------------------------------------------------
    no_write_to_full_lane: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        enqueue |-> (in_mask & lane_full) == '0);

    mask_fifo_never_overflows: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        mask_push |-> mask_ready);

    stage_fifo_never_overflows: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stage_push |-> stage_ready);

    whole_op_or_none: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        in_valid |-> enqueue != drop);

    drop_counts_op: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        drop |-> drop_count == ones(in_mask));

    records_leave_in_order: assert property (@(posedge clk) disable iff (rst || flush || !reset_seen)
        order_ok);

    no_record_from_nothing: assert property (@(posedge clk) disable iff (rst || flush || !reset_seen)
        head_pop && head_item == 2'd0 |-> offered > dropped + sent);

    queue_count_bounded: assert property (@(posedge clk) disable iff (rst || flush || !reset_seen)
        offered - dropped - sent == expected.size() && expected.size() <= LANES * DEPTH + 8);

    head_pop_needs_head: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        head_pop |-> head_valid);

endmodule
