// ============================================================================
// stl_sync_formal.sv : proof harness of the sync record queue
// ============================================================================
`include "stl_defs.vh"

module stl_sync_formal (
    input  wire                               clk,
    input  wire                               rst,

    // Operations at write-back
    input  wire                               chg_valid,
    input  wire [`STL_SQ_LANES-1:0]           chg_mask,
    input  wire [2:0]                         chg_bkt_a,
    input  wire [2:0]                         chg_bkt_b,
    input  wire [`STL_STASH_W-1:0]            chg_stash,
    input  wire [`STL_SF_W-1:0]               state_free,
    input  wire                               chg_walk,
    input  wire                               chg_walk_first,
    input  wire                               chg_walk_last,
    input  wire [7:0]                         chg_walk_gen,

    // Link, host and event side
    input  wire                               m_sync_tready,
    input  wire                               walk_req,
    input  wire [15:0]                        sync_hb,
    input  wire                               ev_ready,
    input  wire                               demote_free,

    // Watched record, chosen in reset and held
    input  wire [5:0]                         watch_op_free,
    input  wire [3:0]                         watch_lane_free
);

    localparam BKT_W = 3;
    localparam LANES = `STL_SQ_LANES;
    localparam SF_W  = `STL_SF_W;
    localparam OP_W  = 6;
    localparam POS_W = 10;

    localparam [3:0] KIND_DATA  = `STL_SRK_DATA;
    localparam [3:0] KIND_START = `STL_SRK_WALK_START;
    localparam [3:0] KIND_END   = `STL_SRK_WALK_END;

    function automatic [POS_W-1:0] ones(input [LANES-1:0] mask);
        integer i;
        begin
            ones = {POS_W{1'b0}};
            for (i = 0; i < LANES; i = i + 1) begin
                ones = ones + {{(POS_W - 1){1'b0}}, mask[i]};
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Reset in the first clock, ACTIVE written in the second
    // ------------------------------------------------------------------------
    // ALONE can be written once at any later clock, which discards the queue
    // with records in every stage, and the block stays ALONE.
    reg started = 1'b0;
    reg role_written;
    reg active;
    reg demoted;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    always @(*) begin
        assume (rst == !started);
    end

    wire       demote        = active && demote_free;
    wire       role_wr_valid = (!rst && !role_written) || demote;
    wire [1:0] role_wr_data  = demote ? `STL_ROLE_ALONE : `STL_ROLE_ACTIVE;

    always @(posedge clk) begin
        role_written <= !rst;
        demoted      <= !rst && (demoted || demote);
        active       <= !rst && role_written && !demoted && !demote;
    end

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire                         m_sync_tvalid;
    wire [`STL_SYNC_W-1:0]       m_sync_tdata;
    wire                         s_sync_tready;
    wire [31:0]                  sync_status;
    wire [31:0]                  sync_seq;
    wire [31:0]                  sync_peer;
    wire [`STL_SCNT*32-1:0]      scnt_flat;
    wire                         sop_valid;
    wire [`STL_SOP_W-1:0]        sop_data;
    wire                         lookup_hold;
    wire                         walk_start;
    wire [7:0]                   walk_gen;
    wire                         walk_abort;
    wire                         walk_room;
    wire [1:0]                   scan_mode;
    wire                         ev_valid;
    wire [`STL_EV_W-1:0]         ev_data;
    wire [1:0]                   ev_lost;
    reg  [LANES*SF_W-1:0]        chg_state;

    stl_sync #(
        .HAS_TREE           (0),
        .HAS_WEIGHT         (0),
        .HAS_ECC            (0),
        .HAS_FTAB           (1),
        .SLOT_W             (2),
        .POOL_W             (1),
        .BKT_W              (BKT_W)
    ) u_sync (
        .clk                (clk),
        .rst                (rst),
        .init_done          (1'b1),
        .m_sync_tvalid      (m_sync_tvalid),
        .m_sync_tready      (m_sync_tready),
        .m_sync_tdata       (m_sync_tdata),
        .s_sync_tvalid      (1'b0),
        .s_sync_tready      (s_sync_tready),
        .s_sync_tdata       ({`STL_SYNC_W{1'b0}}),
        .role_wr_valid      (role_wr_valid),
        .role_wr_data       (role_wr_data),
        .walk_req           (walk_req),
        .sync_hb            (sync_hb),
        .sync_status_period (16'd0),
        .sync_timeout       (16'd0),
        .sync_status        (sync_status),
        .sync_seq           (sync_seq),
        .sync_peer          (sync_peer),
        .scnt_flat          (scnt_flat),
        .chg_valid          (chg_valid),
        .chg_mask           (chg_mask),
        .chg_bkt_a          (chg_bkt_a),
        .chg_bkt_b          (chg_bkt_b),
        .chg_stash          (chg_stash),
        .chg_state          (chg_state),
        .chg_walk           (chg_walk),
        .chg_walk_first     (chg_walk_first),
        .chg_walk_last      (chg_walk_last),
        .chg_walk_gen       (chg_walk_gen),
        .sop_valid          (sop_valid),
        .sop_ready          (1'b1),
        .sop_data           (sop_data),
        .sop_done           (1'b0),
        .sop_added          (1'b0),
        .sop_removed        (1'b0),
        .ecc_lost           (1'b0),
        .lookup_hold        (lookup_hold),
        .walk_start         (walk_start),
        .walk_gen           (walk_gen),
        .walk_abort         (walk_abort),
        .walk_room          (walk_room),
        .scan_mode          (scan_mode),
        .walk_running       (1'b0),
        .restamp_running    (1'b0),
        .scan_grant         (1'b0),
        .ev_valid           (ev_valid),
        .ev_ready           (ev_ready),
        .ev_data            (ev_data),
        .ev_lost            (ev_lost)
    );

    // The queue decides an operation in its input register, one clock after
    // the offer, and reports a drop one clock after that
    wire drop = u_sync.drop;

    // Queue storage
    wire                       enqueue     = u_sync.g_ftab.u_queue.enqueue;
    wire [`STL_SQ_LANES-1:0]   enter_mask  = u_sync.g_ftab.u_queue.in_mask_reg;
    wire [`STL_SQ_LANES-1:0]   full_lanes  = u_sync.g_ftab.u_queue.lane_full;
    wire                       mask_ready  = u_sync.g_ftab.u_queue.mask_ready;
    wire [`STL_SQ_DEPTH_W:0]   mask_count  = u_sync.g_ftab.u_queue.mask_count;
    wire                       stage_push  = u_sync.g_ftab.u_queue.stage_push;
    wire                       stage_ready = u_sync.g_ftab.u_queue.stage_in_ready;

    // ------------------------------------------------------------------------
    // Scanner rules
    // ------------------------------------------------------------------------
    // A walk op carries the generation of a walk already started. The first
    // op of the newest walk carries the first flag and no later op does, and
    // no op of that walk follows the one with the last flag. Ops of older
    // walks may still arrive with any flags.
    reg [7:0] walk_gen_seen;
    reg       walk_seen;
    reg       first_seen;
    reg       last_seen;

    always @(posedge clk) begin
        if (rst) begin
            walk_gen_seen <= 8'd0;
            walk_seen     <= 1'b0;
            first_seen    <= 1'b0;
            last_seen     <= 1'b0;
        end else if (walk_start) begin
            walk_gen_seen <= walk_gen;
            walk_seen     <= 1'b1;
            first_seen    <= 1'b0;
            last_seen     <= 1'b0;
        end else if (chg_valid && chg_walk && (chg_walk_gen == walk_gen_seen)) begin
            first_seen <= 1'b1;
            if (chg_walk_last) begin
                last_seen <= 1'b1;
            end
        end
    end

    wire newest_walk_op = chg_walk && (chg_walk_gen == walk_gen_seen);

    always @(*) begin
        if (!active) begin
            assume (!chg_valid && !walk_req);
        end
        assume (!chg_walk || (chg_valid && (chg_mask != {LANES{1'b0}}) && walk_seen &&
                              (chg_walk_gen <= walk_gen_seen)));
        assume (!newest_walk_op || ((chg_walk_first == !first_seen) && !last_seen));
    end

    // ------------------------------------------------------------------------
    // Watched record
    // ------------------------------------------------------------------------
    reg [OP_W-1:0]  watch_op;
    reg [3:0]       watch_lane;
    reg [OP_W-1:0]  op_count;

    always @(posedge clk) begin
        if (rst) begin
            watch_op   <= watch_op_free;
            watch_lane <= watch_lane_free;
        end
    end

    always @(*) begin
        if (!rst) begin
            assume (watch_lane < LANES);
        end
    end

    wire op_offer    = chg_valid && (chg_mask != {LANES{1'b0}});
    wire watch_offer = op_offer && (op_count == watch_op);

    always @(posedge clk) begin
        if (rst) begin
            op_count <= {OP_W{1'b0}};
        end else if (op_offer) begin
            op_count <= op_count + 1'b1;
        end
    end

    // Only the watched record carries a flow state, the others carry zero.
    // The queue moves the state without looking at it, so a record lost,
    // repeated or moved shows at the watched position as a wrong state.
    integer lane_fill;

    always @(*) begin
        chg_state = {(LANES*SF_W){1'b0}};
        for (lane_fill = 0; lane_fill < LANES; lane_fill = lane_fill + 1) begin
            if (watch_offer && (watch_lane == lane_fill)) begin
                chg_state[lane_fill*SF_W +: SF_W] = state_free;
            end
        end
    end

    // Record fields of the watched lane, from the record layout
    reg [BKT_W-1:0] offer_index;

    always @(*) begin
        offer_index = chg_bkt_a;
        if (watch_lane == 4'd8) begin
            offer_index = chg_stash;
        end else if (watch_lane >= 4'd4) begin
            offer_index = chg_bkt_b;
        end
    end

    reg              watch_offered;
    reg [LANES-1:0]  watch_mask;
    reg [BKT_W-1:0]  watch_index;
    reg [SF_W-1:0]   watch_state;
    reg              watch_walk;
    reg              watch_first;
    reg              watch_last;
    reg [7:0]        watch_gen;

    always @(posedge clk) begin
        if (rst) begin
            watch_offered <= 1'b0;
        end else if (watch_offer) begin
            watch_offered <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst && watch_offer) begin
            watch_mask  <= chg_mask;
            watch_index <= offer_index;
            watch_state <= state_free;
            watch_walk  <= newest_walk_op;
            watch_first <= newest_walk_op && chg_walk_first;
            watch_last  <= newest_walk_op && chg_walk_last;
            watch_gen   <= chg_walk_gen;
        end
    end

    wire              watch_has   = watch_mask[watch_lane];
    wire [LANES-1:0]  below_mask  = watch_mask & ((9'd1 << watch_lane) - 9'd1);
    wire              watch_valid = watch_state[`STL_SF_VALID];

    reg [`STL_SYNC_W-1:0] watch_record;

    always @(*) begin
        watch_record                    = {`STL_SYNC_W{1'b0}};
        watch_record[`STL_SR_KIND]      = KIND_DATA;
        watch_record[`STL_SR_LOC_STASH] = (watch_lane == 4'd8);
        watch_record[`STL_SR_LOC_SUB]   = (watch_lane >= 4'd4) && (watch_lane < 4'd8);
        watch_record[`STL_SR_LOC_WAY]   = (watch_lane == 4'd8) ? 2'd0 : watch_lane[1:0];
        watch_record[`STL_SR_LOC_INDEX] = {{(13 - BKT_W){1'b0}}, watch_index};
        watch_record[`STL_SR_VALID]     = watch_valid;
        if (watch_valid) begin
            watch_record[`STL_SR_CLOSING] = watch_state[`STL_SF_CLOSING];
            watch_record[`STL_SR_MEMBER]  = watch_state[`STL_SF_MEMBER];
            watch_record[`STL_SR_FP]      = watch_state[`STL_SF_FP];
        end
    end

    // ------------------------------------------------------------------------
    // Queue decisions
    // ------------------------------------------------------------------------
    // Positions count the DATA records of operations that were not dropped
    reg              decide_valid;
    reg [LANES-1:0]  decide_mask;
    reg              decide_watch;
    reg              judge_valid;
    reg [LANES-1:0]  judge_mask;
    reg              judge_watch;
    reg [POS_W-1:0]  queued;
    reg [POS_W-1:0]  dropped;
    reg [POS_W-1:0]  dropped_before;
    reg              watch_decided;
    reg              watch_dropped;
    reg [POS_W-1:0]  watch_first_pos;

    always @(posedge clk) begin
        decide_valid <= !rst && op_offer;
        decide_mask  <= chg_mask;
        decide_watch <= watch_offer;
        judge_valid  <= !rst && decide_valid;
        judge_mask   <= decide_mask;
        judge_watch  <= decide_watch;
    end

    always @(posedge clk) begin
        if (rst) begin
            queued         <= {POS_W{1'b0}};
            dropped        <= {POS_W{1'b0}};
            dropped_before <= {POS_W{1'b0}};
            watch_decided  <= 1'b0;
        end else begin
            dropped_before <= dropped;
            if (judge_valid) begin
                if (drop) begin
                    dropped <= dropped + ones(judge_mask);
                end else begin
                    queued <= queued + ones(judge_mask);
                end
            end
            if (judge_valid && judge_watch) begin
                watch_decided   <= 1'b1;
                watch_dropped   <= drop;
                watch_first_pos <= queued;
            end
        end
    end

    wire [POS_W-1:0] watch_pos     = watch_first_pos + ones(below_mask);
    wire [POS_W-1:0] watch_end_pos = watch_first_pos + ones(watch_mask);
    wire             watch_queued  = watch_decided && !watch_dropped;

    // ------------------------------------------------------------------------
    // Records on the link
    // ------------------------------------------------------------------------
    wire        transfer   = m_sync_tvalid && m_sync_tready;
    wire [3:0]  kind       = m_sync_tdata[`STL_SR_KIND];
    wire [1:0]  out_state  = m_sync_tdata[`STL_SR_STATE];
    wire [15:0] out_seq    = m_sync_tdata[`STL_SR_SEQ];
    wire [7:0]  out_gen    = m_sync_tdata[`STL_SR_GEN];
    wire        data_out   = transfer && (kind == KIND_DATA);
    wire        start_out  = transfer && (kind == KIND_START);
    wire        end_out    = transfer && (kind == KIND_END);

    reg                   held;
    reg [`STL_SYNC_W-1:0] held_data;
    reg [POS_W-1:0]       sent;
    reg                   drop_last;
    reg                   skip_due;
    reg                   seq_seen;
    reg [15:0]            seq_last;
    reg                   start_seen;
    reg [7:0]             start_gen;
    reg                   end_seen;
    reg [7:0]             end_gen;
    reg                   gap_due;

    // A record is new on the link in the clock after its load
    wire new_record = m_sync_tvalid && !held;

    always @(posedge clk) begin
        held      <= !rst && m_sync_tvalid && !m_sync_tready;
        held_data <= m_sync_tdata;
        drop_last <= !rst && drop;
    end

    // Drops from the load of one record to the clock before the next load
    always @(posedge clk) begin
        if (rst) begin
            skip_due <= 1'b0;
        end else if (new_record) begin
            skip_due <= drop_last;
        end else if (drop_last) begin
            skip_due <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            sent       <= {POS_W{1'b0}};
            seq_seen   <= 1'b0;
            seq_last   <= 16'd0;
            start_seen <= 1'b0;
            start_gen  <= 8'd0;
            end_seen   <= 1'b0;
            end_gen    <= 8'd0;
            gap_due    <= 1'b0;
        end else begin
            if (judge_valid && judge_watch && drop) begin
                gap_due <= 1'b1;
            end else if (new_record && skip_due) begin
                gap_due <= 1'b0;
            end
            if (data_out) begin
                sent <= sent + 1'b1;
            end
            if (transfer) begin
                seq_seen <= 1'b1;
                seq_last <= out_seq;
            end
            if (start_out) begin
                start_seen <= 1'b1;
                start_gen  <= out_gen;
            end
            if (end_out) begin
                end_seen <= 1'b1;
                end_gen  <= out_gen;
            end
        end
    end

    // Clocks since the demotion, which settles the discard within five
    reg [3:0] demoted_age;

    always @(posedge clk) begin
        if (rst || !demoted) begin
            demoted_age <= 4'd0;
        end else if (demoted_age != 4'hF) begin
            demoted_age <= demoted_age + 4'd1;
        end
    end

    // The DATA record offered at the demotion still leaves, the rest is discarded
    wire [POS_W-1:0] data_offered = {{(POS_W - 1){1'b0}}, m_sync_tvalid && (kind == KIND_DATA)};

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    wire watch_here = data_out && watch_queued && watch_has && (sent == watch_pos);
    wire watch_walk_out = (out_state == `STL_SS_WALK) && (out_gen == watch_gen);

    always @(posedge clk) begin
        if (started && !rst) begin
            drop_needs_operation: assert (!drop || judge_valid);
            dropped_counted: assert (demoted || (scnt_flat[`STL_SCNT_DROPPED*32 +: 32] ==
                                                 {{(32 - POS_W){1'b0}}, dropped_before}));
            discard_counted: assert ((demoted_age < 4'd6) ||
                                     (scnt_flat[`STL_SCNT_DROPPED*32 +: 32] ==
                                      {{(32 - POS_W){1'b0}}, dropped + queued - sent - data_offered}));
            data_held: assert (!held || (m_sync_tvalid && (m_sync_tdata == held_data)));
            nothing_offered_after_demotion: assert (!(demoted && new_record));

            // Queue storage, as in the queue's own checker
            no_write_to_full_lane: assert (!enqueue || ((enter_mask & full_lanes) == {LANES{1'b0}}));
            mask_fifo_never_overflows: assert (!enqueue || mask_ready);
            stage_fifo_never_overflows: assert (!stage_push || stage_ready);

            // Order and content of DATA records
            no_record_from_nothing: assert (!data_out || (sent < queued));
            record_in_order: assert (!watch_here ||
                                     ((m_sync_tdata[127:32] == watch_record[127:32]) &&
                                      (kind == KIND_DATA)));

            // Sequence numbers
            gap_before_later_records: assert (!(new_record && (kind == KIND_DATA) && watch_decided &&
                                                watch_dropped && gap_due &&
                                                (sent >= watch_first_pos)) ||
                                              skip_due);
            seq_one_up: assert (!(new_record && seq_seen && !skip_due) ||
                                (out_seq == seq_last + 16'd1));
            seq_skip_after_drop: assert (!(new_record && seq_seen && skip_due) ||
                                         (out_seq == seq_last + 16'd2));

            // Walk markers
            start_gen_rises: assert (!start_out || !start_seen || (out_gen > start_gen));
            end_closes_started_walk: assert (!end_out || (start_seen && (out_gen == start_gen) &&
                                                          !(end_seen && (end_gen == out_gen))));
            start_before_first_op: assert (!(start_out && watch_offered && watch_first &&
                                             (out_gen == watch_gen)) ||
                                           (watch_queued && (sent == watch_first_pos)));
            walk_record_after_start: assert (!(watch_here && watch_walk && watch_walk_out) ||
                                             (start_seen && (start_gen == watch_gen)));
            end_after_walk_records: assert (!(end_out && watch_offered && watch_walk &&
                                              (out_gen == watch_gen)) ||
                                            (watch_queued && (sent >= watch_end_pos)));
            end_follows_last_op: assert (!(new_record && watch_queued && watch_last &&
                                           (sent >= watch_end_pos) && watch_walk_out) ||
                                         (kind == KIND_END));
        end
    end

    // ------------------------------------------------------------------------
    // Witnesses
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && !rst) begin
            drop_seen: cover (drop);
            lane_full: cover (full_lanes != {LANES{1'b0}});
            seq_skipped: cover (new_record && seq_seen && (out_seq == seq_last + 16'd2));
            sent_after_stall: cover (data_out && held);
            watched_record_sent: cover (watch_here && held);
            mask_fifo_full: cover (mask_count[`STL_SQ_DEPTH_W]);
            walk_closed: cover (end_out && watch_last && watch_queued && (out_gen == watch_gen));
            demoted_while_reading: cover (demoted && !active && u_sync.g_ftab.u_queue.flush &&
                                          u_sync.g_ftab.u_queue.read_valid_reg);
            skip_after_watched_drop: cover (new_record && seq_seen && skip_due && watch_decided &&
                                            watch_dropped && watch_has);
        end
    end

endmodule
