// ============================================================================
// stl_sync_order_chk.sv : order, drops and sequence of sync records
// ============================================================================
`include "stl_defs.vh"

module stl_sync_order_chk #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               active,
    input  logic                               chg_valid,
    input  logic [`STL_SQ_LANES-1:0]           chg_mask,
    input  logic [BKT_W-1:0]                   chg_bkt_a,
    input  logic [BKT_W-1:0]                   chg_bkt_b,
    input  logic [`STL_STASH_W-1:0]            chg_stash,
    input  logic [`STL_SQ_LANES*`STL_SF_W-1:0] chg_state,
    input  logic                               chg_walk,
    input  logic                               chg_walk_first,
    input  logic                               chg_walk_last,
    input  logic [7:0]                         chg_walk_gen,
    input  logic                               walk_start,
    input  logic [7:0]                         walk_gen,
    input  logic                               drop,
    input  logic                               m_sync_tvalid,
    input  logic                               m_sync_tready,
    input  logic [`STL_SYNC_W-1:0]             m_sync_tdata,
    input  logic [`STL_SCNT*32-1:0]            scnt_flat
);

    localparam int LANES = `STL_SQ_LANES;
    localparam int SF_W  = `STL_SF_W;

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    function automatic int unsigned ones(input logic [LANES-1:0] mask);
        int unsigned count = 0;
        for (int i = 0; i < LANES; i++) begin
            count += mask[i];
        end
        return count;
    endfunction

    // ------------------------------------------------------------------------
    // Newest walk
    // ------------------------------------------------------------------------
    logic [7:0] newest_gen;

    always_ff @(posedge clk) begin
        if (rst) begin
            newest_gen <= 8'd0;
        end else if (walk_start) begin
            newest_gen <= walk_gen;
        end
    end

    // ------------------------------------------------------------------------
    // Reference of the DATA records still to load
    // ------------------------------------------------------------------------
    // Records are compared when they are loaded, so a record already offered
    // on the link outlives the discard of the queue at a role change.
    typedef struct packed {
        logic [127:32] body;
        logic          walk;
        logic [7:0]    gen;
        logic          op_first;
        logic          op_last;
        logic          first_of_op;
        logic          last_of_op;
    } record_t;

    record_t expected[$];

    function automatic record_t make_record(input int lane,
                                            input logic [LANES-1:0] mask,
                                            input logic [BKT_W-1:0] bkt_a,
                                            input logic [BKT_W-1:0] bkt_b,
                                            input logic [`STL_STASH_W-1:0] stash,
                                            input logic [SF_W-1:0] state);
        logic [`STL_SYNC_W-1:0] word;
        record_t                entry;
        logic                   valid;
        word  = '0;
        valid = state[`STL_SF_VALID];
        word[`STL_SR_LOC_STASH] = (lane == LANES - 1);
        word[`STL_SR_LOC_SUB]   = (lane >= 4) && (lane < LANES - 1);
        word[`STL_SR_LOC_WAY]   = (lane == LANES - 1) ? 2'd0 : 2'(lane);
        word[`STL_SR_LOC_INDEX] = (lane == LANES - 1) ? 13'(stash) :
                                  (lane >= 4) ? 13'(bkt_b) : 13'(bkt_a);
        word[`STL_SR_VALID]     = valid;
        if (valid) begin
            word[`STL_SR_CLOSING] = state[`STL_SF_CLOSING];
            word[`STL_SR_MEMBER]  = state[`STL_SF_MEMBER];
            word[`STL_SR_FP]      = state[`STL_SF_FP];
        end
        entry             = '0;
        entry.body        = word[127:32];
        entry.first_of_op = (mask & ((LANES'(1) << lane) - 1'b1)) == '0;
        entry.last_of_op  = (mask >> (lane + 1)) == '0;
        return entry;
    endfunction

    // The queue decides an operation in its input register, one clock after
    // the offer, and reports a drop one clock after that
    logic                     decide_valid;
    logic [LANES-1:0]         decide_mask;
    logic [BKT_W-1:0]         decide_bkt_a;
    logic [BKT_W-1:0]         decide_bkt_b;
    logic [`STL_STASH_W-1:0]  decide_stash;
    logic [LANES*SF_W-1:0]    decide_state;
    logic                     decide_walk;
    logic                     decide_first;
    logic                     decide_last;
    logic [7:0]               decide_gen;
    logic                     judge_valid;
    logic [LANES-1:0]         judge_mask;
    logic [BKT_W-1:0]         judge_bkt_a;
    logic [BKT_W-1:0]         judge_bkt_b;
    logic [`STL_STASH_W-1:0]  judge_stash;
    logic [LANES*SF_W-1:0]    judge_state;
    logic                     judge_walk;
    logic                     judge_first;
    logic                     judge_last;
    logic [7:0]               judge_gen;

    wire offer = active && chg_valid && (chg_mask != '0);

    always_ff @(posedge clk) begin
        decide_valid <= !rst && offer;
        decide_mask  <= chg_mask;
        decide_bkt_a <= chg_bkt_a;
        decide_bkt_b <= chg_bkt_b;
        decide_stash <= chg_stash;
        decide_state <= chg_state;
        decide_walk  <= chg_walk && (chg_walk_gen == newest_gen);
        decide_first <= chg_walk_first;
        decide_last  <= chg_walk_last;
        decide_gen   <= chg_walk_gen;
        judge_valid  <= !rst && decide_valid && active;
        judge_mask   <= decide_mask;
        judge_bkt_a  <= decide_bkt_a;
        judge_bkt_b  <= decide_bkt_b;
        judge_stash  <= decide_stash;
        judge_state  <= decide_state;
        judge_walk   <= decide_walk;
        judge_first  <= decide_first;
        judge_last   <= decide_last;
        judge_gen    <= decide_gen;
    end

    // ------------------------------------------------------------------------
    // Records on the link
    // ------------------------------------------------------------------------
    wire        transfer   = m_sync_tvalid && m_sync_tready;
    wire [3:0]  kind       = m_sync_tdata[`STL_SR_KIND];
    wire [1:0]  out_state  = m_sync_tdata[`STL_SR_STATE];
    wire [15:0] out_seq    = m_sync_tdata[`STL_SR_SEQ];
    wire [7:0]  out_gen    = m_sync_tdata[`STL_SR_GEN];
    wire        from_queue = kind != `STL_SRK_STATUS;

    logic held;
    logic drop_last;
    logic skip_due;

    // A record is new on the link in the clock after its load
    wire new_record = m_sync_tvalid && !held;
    wire new_active = new_record && from_queue;
    wire new_data   = new_record && (kind == `STL_SRK_DATA);
    wire new_start  = new_record && (kind == `STL_SRK_WALK_START);
    wire new_end    = new_record && (kind == `STL_SRK_WALK_END);

    always_ff @(posedge clk) begin
        held      <= !rst && m_sync_tvalid && !m_sync_tready;
        drop_last <= !rst && drop;
    end

    // Drops from the load of one record to the clock before the next load
    always_ff @(posedge clk) begin
        if (rst) begin
            skip_due <= 1'b0;
        end else if (new_active) begin
            skip_due <= drop_last;
        end else if (drop_last) begin
            skip_due <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Reference update
    // ------------------------------------------------------------------------
    record_t      front;
    logic         front_valid;
    logic         seq_seen;
    logic [15:0]  seq_last;
    logic         start_seen;
    logic [7:0]   start_gen;
    logic         end_seen;
    logic [7:0]   end_gen;
    logic         walk_done;
    logic [7:0]   walk_done_gen;
    logic [255:0] walk_dropped;
    logic [3:0]   drop_step;
    logic [5:0]   discard;
    logic         gap_due;
    int unsigned  gap_ahead;
    logic         gap_keep;

    always_comb begin
        front_valid = expected.size() > 0;
        front       = front_valid ? expected[0] : '0;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            expected.delete();
            seq_seen     <= 1'b0;
            seq_last     <= '0;
            start_seen   <= 1'b0;
            start_gen    <= '0;
            end_seen     <= 1'b0;
            end_gen      <= '0;
            walk_done    <= 1'b0;
            walk_dropped <= '0;
            drop_step    <= '0;
            discard      <= '0;
            gap_due      <= 1'b0;
            gap_ahead    <= 0;
        end else begin
            if (new_data && front_valid) begin
                if (gap_ahead != 0) begin
                    gap_ahead <= gap_ahead - 1;
                end
                if (front.walk && front.op_last && front.last_of_op) begin
                    walk_done     <= 1'b1;
                    walk_done_gen <= front.gen;
                end
                void'(expected.pop_front());
            end
            if (transfer && from_queue) begin
                seq_seen <= 1'b1;
                seq_last <= out_seq;
            end
            if (new_start) begin
                start_seen <= 1'b1;
                start_gen  <= out_gen;
            end
            if (new_end) begin
                end_seen <= 1'b1;
                end_gen  <= out_gen;
            end

            // Later records of an operation dropped before the skip has left
            gap_keep = gap_due && !(new_active && skip_due);
            if (judge_valid && drop && !gap_keep) begin
                gap_due   <= 1'b1;
                gap_ahead <= expected.size();
            end else if (!gap_keep) begin
                gap_due <= 1'b0;
            end

            drop_step <= (judge_valid && drop) ? 4'(ones(judge_mask)) : 4'd0;
            if (judge_valid && drop && judge_walk) begin
                walk_dropped[judge_gen] <= 1'b1;
            end
            if (judge_valid && !drop) begin
                for (int lane = 0; lane < LANES; lane++) begin
                    if (judge_mask[lane]) begin
                        record_t entry;
                        entry = make_record(lane, judge_mask, judge_bkt_a, judge_bkt_b,
                                            judge_stash, judge_state[lane*SF_W +: SF_W]);
                        entry.walk     = judge_walk;
                        entry.gen      = judge_gen;
                        entry.op_first = judge_walk && judge_first;
                        entry.op_last  = judge_walk && judge_last;
                        expected.push_back(entry);
                    end
                end
            end

            // Leaving ACTIVE discards the queue and the operation deciding now
            discard <= {discard[4:0], !active && (expected.size() > 0 || decide_valid)};
            if (!active) begin
                expected.delete();
                gap_ahead <= 0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Drops
    // ------------------------------------------------------------------------
    // The counter is not compared for six clocks after a role change
    // discards records, because the unit settles and counts that discard a
    // few clocks later. The tests check the count it reaches.
    wire [31:0] dropped_count = scnt_flat[`STL_SCNT_DROPPED*32 +: 32];

    drop_needs_operation: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        drop |-> judge_valid);

    dropped_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !$past(rst) && !$past(rst, 2) && discard == '0 |->
            dropped_count == $past(dropped_count) + 32'($past(drop_step)));

    // ------------------------------------------------------------------------
    // Order and content of DATA records
    // ------------------------------------------------------------------------
    data_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid && !m_sync_tready |=> m_sync_tvalid && $stable(m_sync_tdata));

    no_record_from_nothing: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_data |-> front_valid);

    record_in_order: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_data && front_valid |-> m_sync_tdata[127:32] == front.body);

    // ------------------------------------------------------------------------
    // Sequence numbers
    // ------------------------------------------------------------------------
    seq_one_up: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_active && seq_seen && !skip_due |-> out_seq == 16'(seq_last + 1));

    seq_skip_after_drop: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_active && seq_seen && skip_due |-> out_seq == 16'(seq_last + 2));

    gap_before_later_records: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_data && gap_due && gap_ahead == 0 |-> skip_due);

    // ------------------------------------------------------------------------
    // Walk markers
    // ------------------------------------------------------------------------
    start_gen_rises: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_start && start_seen |-> out_gen > start_gen);

    end_closes_started_walk: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_end |-> start_seen && out_gen == start_gen && !(end_seen && end_gen == out_gen));

    start_before_first_op: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_start |-> front_valid && front.op_first && front.first_of_op && front.gen == out_gen);

    walk_record_after_start: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_data && front_valid && front.walk && out_state == `STL_SS_WALK && out_gen == front.gen |->
            start_seen && start_gen == front.gen);

    end_after_walk_records: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_end |-> !walk_dropped[out_gen] && walk_done && walk_done_gen == out_gen &&
                    !(front_valid && front.walk && front.gen == out_gen));

    end_follows_last_op: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        new_active && walk_done && out_state == `STL_SS_WALK && out_gen == walk_done_gen |->
            kind == `STL_SRK_WALK_END);

endmodule
