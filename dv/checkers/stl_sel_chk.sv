// ============================================================================
// stl_sel_chk.sv : assertions of the selector
// ============================================================================
`include "stl_defs.vh"

module stl_sel_chk #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB,
    parameter SLOT_W   = `STL_DEF_SLOT_W,
    parameter POOL_W   = `STL_DEF_POOL_W
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     in_valid,
    input  logic [`STL_CTX_W-1:0]    in_ctx,
    input  logic                     in_need_sel,
    input  logic [2:0]               in_sel_status,
    input  logic [SLOT_W-1:0]        in_sel_slot,
    input  logic [(1<<SLOT_W)-1:0]   keep_map0,
    input  logic [(1<<SLOT_W)-1:0]   keep_map1,
    input  logic [`STL_LOC_N-1:0]    wb_new,
    input  logic                     wb_new_flow,
    input  logic                     flowlet_boundary,
    input  logic                     dec_valid,
    input  logic [`STL_DEC_W-1:0]    dec_data,
    input  logic                     ev_valid,
    input  logic [`STL_EV_W-1:0]     ev_data,
    input  logic                     pend_inc_valid,
    input  logic [SLOT_W-1:0]        pend_inc_slot,
    input  logic                     conn_inc_valid,
    input  logic [SLOT_W-1:0]        conn_inc_slot,
    input  logic                     conn_dec_valid,
    input  logic [SLOT_W-1:0]        conn_dec_slot,
    input  logic                     conn_scan_valid,
    input  logic [SLOT_W-1:0]        conn_scan_slot,
    input  logic [SLOT_W-1:0]        hit_member,
    input  logic [`STL_LOC_N-1:0]    scan_delete,
    input  logic [`STL_LOC_N*SLOT_W-1:0] loc_member,
    input  logic                     cnt_valid,
    input  logic [POOL_W-1:0]        cnt_pool,
    input  logic [SLOT_W-1:0]        cnt_slot,
    input  logic [`STL_CF_W-1:0]     cnt_flags,
    input  logic                     gcnt_inserted,
    input  logic                     gcnt_scan,
    input  logic [3:0]               gcnt_aged,
    input  logic [3:0]               gcnt_closed,
    input  logic [3:0]               gcnt_purged,
    input  logic                     gcnt_sync_added,
    input  logic                     gcnt_sync_removed,
    input  logic                     sop_done,
    input  logic                     sop_added,
    input  logic                     sop_removed,
    input  logic                     sync_active,
    input  logic                     chg_valid,
    input  logic [`STL_SQ_LANES-1:0] chg_mask,
    input  logic                     chg_walk,
    input  logic                     chg_walk_first,
    input  logic                     chg_walk_last,
    input  logic [7:0]               chg_walk_gen
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // ------------------------------------------------------------------------
    // Operations in flight
    // ------------------------------------------------------------------------
    typedef struct packed {
        logic                  valid;
        logic                  need;
        logic [2:0]            status;
        logic [SLOT_W-1:0]     slot;
        logic [`STL_CTX_W-1:0] ctx;
    } op_t;

    op_t flight [2];

    always_ff @(posedge clk) begin
        if (rst) begin
            flight[0].valid <= 1'b0;
            flight[1].valid <= 1'b0;
        end else begin
            flight[0] <= '{valid: in_valid, need: in_valid && in_need_sel, status: in_sel_status,
                           slot: in_sel_slot, ctx: in_ctx};
            flight[1] <= flight[0];
        end
    end

    // ------------------------------------------------------------------------
    // Decision-time values, held to the clock of the outputs
    // ------------------------------------------------------------------------
    logic [SLOT_W-1:0]               old_member;
    logic [`STL_LOC_N-1:0]           delete_seen;
    logic [`STL_LOC_N*SLOT_W-1:0]    member_seen;

    always_ff @(posedge clk) begin
        old_member  <= hit_member;
        delete_seen <= scan_delete;
        member_seen <= loc_member;
    end

    // ------------------------------------------------------------------------
    // Scan decrements expected, in location order
    // ------------------------------------------------------------------------
    localparam int SPOTS = `STL_LOC_WAYS + 1;

    logic [SLOT_W-1:0] want_slot [SPOTS];
    int                want_total;
    int                want_sent;
    int                since_scan;
    logic [SLOT_W-1:0] fresh_slot [SPOTS];
    int                fresh_total;
    logic [SLOT_W-1:0] list_slot [SPOTS];
    int                list_total;
    int                list_sent;

    always_comb begin
        fresh_total = 0;
        for (int s = 0; s < SPOTS; s++) begin
            fresh_slot[s] = '0;
        end
        for (int l = 0; l < `STL_LOC_N; l++) begin
            if (delete_seen[l]) begin
                fresh_slot[fresh_total] = member_seen[l*SLOT_W +: SLOT_W];
                fresh_total++;
            end
        end
        for (int s = 0; s < SPOTS; s++) begin
            list_slot[s] = gcnt_scan ? fresh_slot[s] : want_slot[s];
        end
        list_total = gcnt_scan ? fresh_total : want_total;
        list_sent  = gcnt_scan ? 0 : want_sent;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            want_total <= 0;
            want_sent  <= 0;
            since_scan <= SPOTS;
        end else begin
            want_slot  <= list_slot;
            want_total <= list_total;
            want_sent  <= list_sent + int'(conn_scan_valid);
            since_scan <= gcnt_scan ? 1 : since_scan + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Fields of the decided operation
    // ------------------------------------------------------------------------
    op_t                        op;
    logic [2:0]                 status;
    logic [`STL_SLOT_MAX_W-1:0] member;
    logic                       selected;
    logic                       in_pool;
    logic                       kept;
    logic [3:0]                 event_type;
    logic                       flowlet;
    logic                       by_eviction;
    logic                       adds_member;
    logic                       removes_member;
    logic [SLOT_W-1:0]          removed_slot;
    logic                       sync_op;
    logic                       scan_op;

    always_comb begin
        op         = flight[1];
        status     = dec_data[`STL_DEC_STATUS];
        member     = dec_data[`STL_DEC_MEMBER];
        selected   = status inside {`STL_STS_P2C, `STL_STS_ROOT, `STL_STS_FALLBACK};
        in_pool    = ((member ^ op.ctx[`STL_CTX_BASE]) >> op.ctx[`STL_CTX_SIZE_LOG]) == '0;
        kept       = op.ctx[`STL_CTX_EPOCH] & 8'd1 ? keep_map1[member[SLOT_W-1:0]] :
                                                     keep_map0[member[SLOT_W-1:0]];
        event_type = ev_data[`STL_EV_TYPE];
        flowlet    = dec_data[`STL_DEC_FLOWLET];
        by_eviction    = ev_valid && event_type == `STL_EVT_EVICTED;
        adds_member    = dec_data[`STL_DEC_INSERT] || dec_data[`STL_DEC_REHOME] || flowlet;
        removes_member = by_eviction || dec_data[`STL_DEC_DELETE] || dec_data[`STL_DEC_REHOME] ||
                         flowlet;
        removed_slot   = by_eviction ? SLOT_W'(ev_data[`STL_EV_SLOT]) : old_member;
        sync_op        = op.valid && op.ctx[`STL_CTX_SCAN] && op.ctx[`STL_CTX_SYNC];
        scan_op        = op.valid && op.ctx[`STL_CTX_SCAN] && !op.ctx[`STL_CTX_SYNC];
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    fixed_latency: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid == (op.valid && !op.ctx[`STL_CTX_SCAN]) &&
        (!dec_valid || (dec_data[`STL_DEC_SEQ] == op.ctx[`STL_CTX_SEQ] &&
                        dec_data[`STL_DEC_POOL] == op.ctx[`STL_CTX_POOL])));

    // The early check must have started the sampler for every lookup that
    // ends up needing a member
    selection_was_started: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && selected |-> op.need && status == op.status && member == op.slot);

    reserved_zero: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid |-> dec_data[`STL_DEC_W-1:53] == '0);

    no_pool: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && !op.ctx[`STL_CTX_PVALID] |->
        status == `STL_STS_NOPOOL && member == '0 && dec_data[`STL_DEC_EPOCH] == '0 &&
        dec_data[52:48] == '0 && wb_new == '0);

    hit_member_kept: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_HIT] |-> status == `STL_STS_HIT && in_pool && kept);

    hit_only_with_table: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid |-> HAS_FTAB != 0 || (!dec_data[`STL_DEC_HIT] && dec_data[52:48] == '0));

    empty_changes_nothing: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && status == `STL_STS_EMPTY |->
        member == '0 && dec_data[52:48] == '0 && wb_new == '0 && !pend_inc_valid &&
        !conn_inc_valid && !conn_dec_valid);

    // A RST on a hit that would rehome deletes nothing at LIMIT, as at EMPTY
    limit_changes_nothing: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && status == `STL_STS_LIMIT |->
        op.need && op.status == `STL_STS_LIMIT && op.ctx[`STL_CTX_UPCNT] != '0 &&
        member == '0 && dec_data[52:48] == '0 && wb_new == '0 && !pend_inc_valid &&
        !conn_inc_valid && !conn_dec_valid && (!ev_valid || event_type == `STL_EVT_POOL_FULL));

    limit_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_valid |-> cnt_flags[`STL_CF_LIMIT] == (status == `STL_STS_LIMIT));

    pool_full_event: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid && event_type == `STL_EVT_POOL_FULL |->
        dec_valid && status == `STL_STS_LIMIT &&
        ev_data[`STL_EV_POOL] == op.ctx[`STL_CTX_POOL] &&
        ev_data[`STL_EV_W-1:16] == '0 && ev_data[7:4] == '0);

    // ------------------------------------------------------------------------
    // Live count requests
    // ------------------------------------------------------------------------
    // The requests of a sync op are checked against the table reference
    count_inc_of_new_member: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        conn_inc_valid |-> sync_op || (dec_valid && adds_member && conn_inc_slot == member[SLOT_W-1:0]));

    count_dec_of_old_member: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        conn_dec_valid |-> sync_op || (dec_valid && removes_member && conn_dec_slot == removed_slot));

    // A missing request is allowed only as half of a cancelled pair
    count_inc_sent: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && adds_member && !conn_inc_valid |->
        removes_member && !conn_dec_valid && removed_slot == member[SLOT_W-1:0]);

    count_dec_sent: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && removes_member && !conn_dec_valid |->
        adds_member && !conn_inc_valid && removed_slot == member[SLOT_W-1:0]);

    count_pair_differs: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        conn_inc_valid && conn_dec_valid |-> conn_inc_slot != conn_dec_slot);

    count_none_without_table: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        HAS_FTAB == 0 |-> !conn_inc_valid && !conn_dec_valid && !conn_scan_valid);

    // Every entry a scan op removes is decremented once, from the decision
    // edge on, one a clock in location order
    scan_decrements: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        conn_scan_valid == (list_sent < list_total) &&
        (!conn_scan_valid || conn_scan_slot == list_slot[list_sent]));

    // Scan ops are spaced so that one op's decrements end before the next
    // op is decided, and the serializer never drops a decrement
    scan_ops_spaced: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        HAS_FTAB != 0 && gcnt_scan |-> since_scan >= SPOTS && want_sent == want_total);

    // Every decision that takes a new member, a new flowlet included, must
    // have had the sampler started at L6
    new_member_was_sampled: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && (flowlet || dec_data[`STL_DEC_REHOME] || dec_data[`STL_DEC_INSERT]) |->
        op.need);

    flowlet_decision: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && flowlet |->
        HAS_FTAB != 0 && op.ctx[`STL_CTX_GAP] != '0 && selected && !dec_data[`STL_DEC_HIT] &&
        dec_data[51:48] == '0 && !op.ctx[`STL_CTX_FIN] && !op.ctx[`STL_CTX_RST] &&
        wb_new != '0 && !wb_new_flow && !ev_valid);

    flowlet_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_valid |-> cnt_flags[`STL_CF_FLOWLET] == dec_data[`STL_DEC_FLOWLET] &&
        (!cnt_flags[`STL_CF_FLOWLET] || (cnt_flags[`STL_CF_MEMBER] && !cnt_flags[`STL_CF_NEW] &&
                                         !cnt_flags[`STL_CF_REHOME])));

    // A marked hit at a flowlet boundary needs a selection result even when
    // that result turns out EMPTY and the member is kept
    boundary_was_sampled: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        flowlet_boundary |-> flight[0].valid && flight[0].need);

    pending_per_selection: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        pend_inc_valid == (dec_valid && selected) &&
        (!pend_inc_valid || pend_inc_slot == member[SLOT_W-1:0]));

    insert_writes_new_flow: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && (dec_data[`STL_DEC_INSERT] || dec_data[`STL_DEC_REHOME]) |-> wb_new_flow);

    insert_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        gcnt_inserted == (dec_valid && dec_data[`STL_DEC_INSERT]));

    counts_per_decision: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_valid == dec_valid &&
        (!cnt_valid || (cnt_pool == op.ctx[`STL_CTX_POOL] && cnt_flags[`STL_CF_LOOKUP] &&
                        cnt_flags[`STL_CF_HIT] == dec_data[`STL_DEC_HIT] &&
                        (!cnt_flags[`STL_CF_MEMBER] || cnt_slot == member[SLOT_W-1:0]))));

    scan_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        gcnt_scan == scan_op);

    // ------------------------------------------------------------------------
    // Sync ops, scan modes and change reports
    // ------------------------------------------------------------------------
    sync_decided: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_done == (sync_op && HAS_FTAB != 0) && !(sop_added && sop_removed) &&
        gcnt_sync_added == sop_added && gcnt_sync_removed == sop_removed &&
        (sop_done || (!sop_added && !sop_removed)));

    sync_added_needs_valid: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_added |-> op.ctx[`STL_CTX_SYNC_VALID]);

    sync_removed_needs_invalid: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_removed |-> !op.ctx[`STL_CTX_SYNC_VALID]);

    no_aging_when_barred: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        op.valid && op.ctx[`STL_CTX_NO_AGE] |-> gcnt_aged == '0 && gcnt_closed == '0);

    no_purge_when_barred: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        op.valid && op.ctx[`STL_CTX_NO_PURGE] |-> gcnt_purged == '0);

    sync_removes_nothing_else: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sync_op |-> gcnt_aged == '0 && gcnt_closed == '0 && gcnt_purged == '0 && !gcnt_inserted);

    // Changes are captured only for operations written back while ACTIVE
    logic active_seen;

    always_ff @(posedge clk) begin
        active_seen <= !rst && sync_active;
    end

    change_per_operation: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        chg_valid == (HAS_FTAB != 0 && op.valid && !sync_op && active_seen) &&
        (chg_valid || chg_mask == '0));

    walk_changes: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        chg_walk == (HAS_FTAB != 0 && scan_op && op.ctx[`STL_CTX_WALK] && active_seen) &&
        chg_walk_first == (chg_walk && op.ctx[`STL_CTX_WALK_FIRST]) &&
        chg_walk_last == (chg_walk && op.ctx[`STL_CTX_WALK_LAST]) &&
        (!chg_walk || (chg_mask == '1 && chg_walk_gen == op.ctx[`STL_CTX_WALK_GEN])));

    event_kind: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid |-> event_type inside {`STL_EVT_REHOMED, `STL_EVT_EVICTED, `STL_EVT_POOL_EMPTY,
                                        `STL_EVT_POOL_FULL});

    rehome_event: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_REHOME] |-> ev_valid && event_type == `STL_EVT_REHOMED);

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    rehomed: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_REHOME]);

    evicted: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid && event_type == `STL_EVT_EVICTED);

    pool_empty: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid && event_type == `STL_EVT_POOL_EMPTY);

    pool_full: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid && event_type == `STL_EVT_POOL_FULL);

    count_pair_cancelled: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && adds_member && removes_member && !conn_inc_valid);

    nine_scan_decrements: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        gcnt_scan && list_total == SPOTS);

    flowlet_started: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && flowlet);

    flowlet_kept_at_empty: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_HIT] && op.ctx[`STL_CTX_GAP] != '0 && op.need &&
        (op.status == `STL_STS_EMPTY || op.ctx[`STL_CTX_UPCNT] == '0));

    flowlet_kept_at_limit: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_HIT] && op.ctx[`STL_CTX_GAP] != '0 && op.need &&
        op.status == `STL_STS_LIMIT);

    closing_marked: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_CLOSING]);

    sync_added: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_added);

    sync_removed: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_removed);

    sync_replaced: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_done && !sop_added && !sop_removed && op.ctx[`STL_CTX_SYNC_VALID]);

endmodule
