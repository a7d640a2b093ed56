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
    input  logic                     cnt_valid,
    input  logic [POOL_W-1:0]        cnt_pool,
    input  logic [SLOT_W-1:0]        cnt_slot,
    input  logic [`STL_CF_W-1:0]     cnt_flags,
    input  logic                     gcnt_inserted,
    input  logic                     gcnt_scan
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
        member == '0 && dec_data[52:48] == '0 && wb_new == '0 && !pend_inc_valid);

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
        gcnt_scan == (op.valid && op.ctx[`STL_CTX_SCAN]));

    event_kind: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid |-> event_type inside {`STL_EVT_REHOMED, `STL_EVT_EVICTED, `STL_EVT_POOL_EMPTY});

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

    flowlet_started: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && flowlet);

    flowlet_kept_at_empty: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_HIT] && op.ctx[`STL_CTX_GAP] != '0 && op.need &&
        (op.status == `STL_STS_EMPTY || op.ctx[`STL_CTX_UPCNT] == '0));

    closing_marked: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid && dec_data[`STL_DEC_CLOSING]);

endmodule
