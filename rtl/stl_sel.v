// ============================================================================
// stl_sel.v : decision, table writes, events and counts per lookup
// ============================================================================
`include "stl_defs.vh"

module stl_sel #(
    // The sampler has already applied the tree and weight options
    // verilator lint_off UNUSEDPARAM
    parameter HAS_TREE   = `STL_DEF_HAS_TREE,
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    // verilator lint_on UNUSEDPARAM
    parameter HAS_ECC    = `STL_DEF_HAS_ECC,
    parameter HAS_FTAB   = `STL_DEF_HAS_FTAB,
    parameter SLOT_W     = `STL_DEF_SLOT_W,
    parameter POOL_W     = `STL_DEF_POOL_W,
    parameter BKT_W      = `STL_DEF_BKT_W
) (
    input  wire                                      clk,
    input  wire                                      rst,

    input  wire                                      in_valid,
    input  wire [`STL_VIEW_COPIES-1:0]               in_valid_copy,
    input  wire [`STL_CTX_W-1:0]                     in_ctx,
    input  wire                                      in_need_sel,
    input  wire [2:0]                                in_sel_status,
    input  wire [SLOT_W-1:0]                         in_sel_slot,

    input  wire [(1<<SLOT_W)-1:0]                    keep_map0,
    input  wire [(1<<SLOT_W)-1:0]                    keep_map1,
    input  wire [`STL_TICK_W-1:0]                    idle_timeout,
    input  wire [`STL_TICK_W-1:0]                    close_timeout,

    // Bucket view from the flow table at L14
    input  wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       view_way_data,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_hit,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_corr,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_lost,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_stored,
    input  wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] view_way_syndrome,
    input  wire [1:0]                                view_key_eq,
    input  wire [1:0]                                view_bkt_a_eq,
    input  wire [1:0]                                view_bkt_b_eq,
    input  wire [`STL_STASH*`STL_ENT_W-1:0]          view_stash,
    input  wire                                      view_inject_corr,
    input  wire                                      view_inject_lost,
    input  wire                                      view_inject_stored,
    input  wire [`STL_ENT_CHECK_W-1:0]               view_inject_syndrome,

    // Table writes at L16
    output reg  [BKT_W-1:0]                          wb_bkt_a,
    output reg  [BKT_W-1:0]                          wb_bkt_b,
    output reg  [`STL_LOC_N-1:0]                     wb_new,
    output reg  [`STL_ENT_W-1:0]                     wb_entry,
    output reg                                       wb_new_flow,
    output reg  [`STL_LOC_N-1:0]                     wb_inv,
    output reg                                       wb_restamp,
    output reg  [`STL_LOC_WAYS-1:0]                  wb_scrub,
    output reg  [`STL_LOC_WAYS*`STL_ENT_W-1:0]       wb_scrub_data,
    output reg                                       wb_ecc_valid,
    output reg  [`STL_EV_W-1:0]                      wb_ecc_data,
    output reg  [3:0]                                wb_ecc_corr,

    output reg                                       dec_valid,
    output reg  [`STL_DEC_W-1:0]                     dec_data,
    output reg                                       ev_valid,
    output reg  [`STL_EV_W-1:0]                      ev_data,
    output reg                                       pend_inc_valid,
    output reg  [SLOT_W-1:0]                         pend_inc_slot,
    output wire                                      conn_inc_valid,
    output wire [SLOT_W-1:0]                         conn_inc_slot,
    output wire                                      conn_dec_valid,
    output wire [SLOT_W-1:0]                         conn_dec_slot,
    output wire                                      conn_scan_valid,
    output wire [SLOT_W-1:0]                         conn_scan_slot,
    output reg                                       cnt_valid,
    output reg  [POOL_W-1:0]                         cnt_pool,
    output reg  [SLOT_W-1:0]                         cnt_slot,
    output reg  [`STL_CF_W-1:0]                      cnt_flags,
    output reg                                       gcnt_inserted,
    output reg  [3:0]                                gcnt_aged,
    output reg  [3:0]                                gcnt_closed,
    output reg                                       gcnt_reset,
    output reg                                       gcnt_evicted,
    output reg  [3:0]                                gcnt_ecc_lost,
    output reg  [3:0]                                gcnt_purged,
    output reg                                       gcnt_scan,
    output reg                                       gcnt_sync_added,
    output reg                                       gcnt_sync_removed,

    // Flow state changes at write-back
    input  wire                                      sync_active,
    output wire                                      chg_valid,
    output wire [`STL_SQ_LANES-1:0]                  chg_mask,
    output wire [BKT_W-1:0]                          chg_bkt_a,
    output wire [BKT_W-1:0]                          chg_bkt_b,
    output wire [`STL_STASH_W-1:0]                   chg_stash,
    output wire [`STL_SQ_LANES*`STL_SF_W-1:0]        chg_state,
    output wire                                      chg_walk,
    output wire                                      chg_walk_first,
    output wire                                      chg_walk_last,
    output wire [7:0]                                chg_walk_gen,

    // Sync ops decided
    output reg                                       sop_done,
    output reg                                       sop_added,
    output reg                                       sop_removed,
    output reg                                       ecc_lost_any
);

    localparam N_POOLS = (1 << POOL_W);
    localparam WAYS    = `STL_LOC_WAYS;
    localparam STASH   = `STL_STASH;
    localparam LOCS    = `STL_LOC_N;
    localparam ENT_W   = `STL_ENT_W;
    localparam CHK_W   = `STL_ENT_CHECK_W;
    localparam TICK_W  = `STL_TICK_W;
    localparam FTICK_W = `STL_FTICK_W;
    localparam GAP_W   = `STL_GAP_W;
    localparam SLOT_F  = `STL_SLOT_MAX_W;
    localparam FP_W    = `STL_FP_W;
    localparam FTAB    = (HAS_FTAB != 0);
    localparam ECC     = (HAS_FTAB != 0) && (HAS_ECC != 0);

    // ------------------------------------------------------------------------
    // L15 view
    // ------------------------------------------------------------------------
    wire                    v_valid;
    // Only some context fields matter here, and the selection flag is read
    // by the bound checker
    // verilator lint_off UNUSEDSIGNAL
    wire [`STL_CTX_W-1:0]   v_ctx;
    wire                    v_need_sel;
    // verilator lint_on UNUSEDSIGNAL
    wire [2:0]              v_sel_status;
    wire [SLOT_W-1:0]       v_sel_slot;
    wire [1:0]              v_sel_keep;
    wire [LOCS*ENT_W-1:0]   v_entry;
    wire [LOCS-1:0]         v_hit;
    wire [WAYS-1:0]         v_corr;
    wire [WAYS-1:0]         v_lost;
    wire [WAYS-1:0]         v_stored;
    wire [WAYS*CHK_W-1:0]   v_syndrome;
    wire [LOCS*TICK_W-1:0]  v_age;
    wire [LOCS*FTICK_W-1:0] v_flowlet_age;
    wire [TICK_W-1:0]       v_age_new;
    wire [FTICK_W-1:0]      v_flowlet_age_new;
    wire                    v_key_eq;
    wire                    v_bkt_a_eq;
    wire                    v_bkt_b_eq;

    stl_sel_view #(
        .SLOT_W (SLOT_W)
    ) u_view (
        .clk               (clk),
        .rst               (rst),
        .in_valid          (in_valid),
        .in_valid_copy     (in_valid_copy),
        .in_ctx            (in_ctx),
        .in_need_sel       (in_need_sel),
        .in_sel_status     (in_sel_status),
        .in_sel_slot       (in_sel_slot),
        .keep_map0         (keep_map0),
        .keep_map1         (keep_map1),
        .view_way_data     (view_way_data),
        .view_way_hit      (view_way_hit),
        .view_way_corr     (view_way_corr),
        .view_way_lost     (view_way_lost),
        .view_way_stored   (view_way_stored),
        .view_way_syndrome (view_way_syndrome),
        .view_key_eq       (view_key_eq),
        .view_bkt_a_eq     (view_bkt_a_eq),
        .view_bkt_b_eq     (view_bkt_b_eq),
        .view_stash        (view_stash),
        .view_inject_corr  (view_inject_corr),
        .view_inject_lost  (view_inject_lost),
        .view_inject_stored (view_inject_stored),
        .view_inject_syndrome (view_inject_syndrome),
        .wb_new            (wb_new),
        .wb_entry          (wb_entry),
        .wb_inv            (wb_inv),
        .wb_restamp        (wb_restamp),
        .wb_scrub          (wb_scrub),
        .wb_scrub_data     (wb_scrub_data),
        .out_valid         (v_valid),
        .out_ctx           (v_ctx),
        .out_need_sel      (v_need_sel),
        .out_sel_status    (v_sel_status),
        .out_sel_slot      (v_sel_slot),
        .out_sel_keep      (v_sel_keep),
        .out_entry         (v_entry),
        .out_hit           (v_hit),
        .out_corr          (v_corr),
        .out_lost          (v_lost),
        .out_stored        (v_stored),
        .out_syndrome      (v_syndrome),
        .out_age           (v_age),
        .out_flowlet_age   (v_flowlet_age),
        .out_age_new       (v_age_new),
        .out_flowlet_age_new (v_flowlet_age_new),
        .out_key_eq        (v_key_eq),
        .out_bkt_a_eq      (v_bkt_a_eq),
        .out_bkt_b_eq      (v_bkt_b_eq)
    );

    // Context fields
    wire                    scan      = v_ctx[`STL_CTX_SCAN];
    wire                    fin       = v_ctx[`STL_CTX_FIN];
    wire                    reset_bit = v_ctx[`STL_CTX_RST];
    wire                    syn       = v_ctx[`STL_CTX_SYN];
    wire [`STL_SEQ_W-1:0]   seq       = v_ctx[`STL_CTX_SEQ];
    wire [`STL_POOL_MAX_W-1:0] pool   = v_ctx[`STL_CTX_POOL];
    wire [`STL_EPOCH_W-1:0] epoch     = v_ctx[`STL_CTX_EPOCH];
    wire                    pvalid    = v_ctx[`STL_CTX_PVALID];
    wire [SLOT_F-1:0]       base      = v_ctx[`STL_CTX_BASE];
    wire [3:0]              size_log  = v_ctx[`STL_CTX_SIZE_LOG];
    wire [12:0]             upcnt     = v_ctx[`STL_CTX_UPCNT];
    wire [FP_W-1:0]         fp        = v_ctx[`STL_CTX_FP];
    wire [TICK_W-1:0]       op_tick   = v_ctx[`STL_CTX_TICK];
    wire [FTICK_W-1:0]      op_ftick  = v_ctx[`STL_CTX_FTICK];
    wire [GAP_W-1:0]        gap       = v_ctx[`STL_CTX_GAP];
    // Bucket indices use the low BKT_W bits of their context fields
    // verilator lint_off UNUSEDSIGNAL
    wire [`STL_BKT_MAX_W-1:0] bkt_a_field = v_ctx[`STL_CTX_BKT_A];
    wire [`STL_BKT_MAX_W-1:0] bkt_b_field = v_ctx[`STL_CTX_BKT_B];
    // verilator lint_on UNUSEDSIGNAL
    wire [BKT_W-1:0]        bkt_a     = bkt_a_field[BKT_W-1:0];
    wire [BKT_W-1:0]        bkt_b     = bkt_b_field[BKT_W-1:0];

    wire                    sync      = v_ctx[`STL_CTX_SYNC];
    wire                    walk      = v_ctx[`STL_CTX_WALK];
    wire                    no_age    = v_ctx[`STL_CTX_NO_AGE];
    wire                    no_purge  = v_ctx[`STL_CTX_NO_PURGE];
    wire                    restamp   = v_ctx[`STL_CTX_RESTAMP];
    wire                    sync_valid = v_ctx[`STL_CTX_SYNC_VALID];
    wire [2:0]              sync_way  = {v_ctx[`STL_CTX_SYNC_SUB], v_ctx[`STL_CTX_SYNC_WAY]};
    wire [SLOT_F-1:0]       sync_member = v_ctx[`STL_CTX_SYNC_MEMBER];

    wire                    lookup    = v_valid && !scan;
    wire                    scan_op   = v_valid && scan && !sync && FTAB;
    wire                    sync_op   = v_valid && scan && sync && FTAB;
    wire                    walk_op   = scan_op && walk;
    wire                    restamp_op = scan_op && restamp;
    wire                    resolved  = lookup && pvalid;
    wire                    parity    = (epoch & 8'd1) != 8'd0;

    // ------------------------------------------------------------------------
    // Write of one ahead, applied as masks
    // ------------------------------------------------------------------------
    // Keep bits of the member that the write of one ahead stores, or live
    // when that write is a kept rewrite
    reg  [1:0]      wb_keep_reg;
    reg             wb_keep_live_reg;

    // A restamp of one ahead keeps each entry's key, member and hit, and
    // gives its ways and stash entry the stamps of that op
    wire [LOCS-1:0] in_view = {{STASH{1'b1}}, {4{v_bkt_b_eq}}, {4{v_bkt_a_eq}}};
    wire [LOCS-1:0] near_new  = wb_new & in_view;
    wire [LOCS-1:0] near_key  = wb_restamp ? {LOCS{1'b0}} : near_new;
    wire [LOCS-1:0] near_inv  = wb_inv & in_view;
    wire [WAYS-1:0] near_scrub = wb_scrub & in_view[WAYS-1:0];
    wire [WAYS-1:0] near_corr = near_new[WAYS-1:0] & {WAYS{view_inject_corr}};
    wire [WAYS-1:0] near_lost = near_new[WAYS-1:0] & {WAYS{view_inject_lost}};
    wire [WAYS-1:0] near_stored = near_new[WAYS-1:0] & {WAYS{view_inject_stored}};
    wire [LOCS-1:0] near_lost_loc = {{STASH{1'b0}}, near_lost};
    wire [WAYS-1:0] near_touch = near_new[WAYS-1:0] | near_inv[WAYS-1:0] | near_scrub;
    wire [LOCS-1:0] near_stamp = near_new |
                                 {{STASH{1'b0}}, near_scrub & {WAYS{wb_restamp}}};

    reg  [LOCS-1:0]         loc_valid;
    reg  [LOCS-1:0]         loc_hit;
    reg  [LOCS*ENT_W-1:0]   loc_entry;
    reg  [LOCS*SLOT_W-1:0]  loc_member;
    reg  [LOCS-1:0]         loc_closing;
    reg  [LOCS*TICK_W-1:0]  loc_age;
    reg  [LOCS*FTICK_W-1:0] loc_flowlet_age;

    integer location;
    always @(*) begin
        for (location = 0; location < LOCS; location = location + 1) begin
            loc_valid[location] = v_entry[location*ENT_W + `STL_ENT_VALID];
            loc_entry[location*ENT_W +: ENT_W] = near_new[location] ? wb_entry :
                                                 v_entry[location*ENT_W +: ENT_W];
            loc_member[location*SLOT_W +: SLOT_W] =
                loc_entry[location*ENT_W + `STL_ENT_SLOT_LSB +: SLOT_W];
            loc_closing[location] = loc_entry[location*ENT_W + `STL_ENT_CLOSING];
            loc_age[location*TICK_W +: TICK_W] = near_stamp[location] ? v_age_new :
                                                 v_age[location*TICK_W +: TICK_W];
            loc_flowlet_age[location*FTICK_W +: FTICK_W] =
                near_stamp[location] ? v_flowlet_age_new : v_flowlet_age[location*FTICK_W +: FTICK_W];
        end
        loc_valid = (loc_valid & ~near_inv & ~near_new) | (near_new & ~near_lost_loc);
        loc_hit   = (v_hit & ~near_inv & ~near_key) |
                    (near_key & ~near_lost_loc & {LOCS{v_key_eq}});
        if (!FTAB) begin
            loc_valid = {LOCS{1'b0}};
            loc_hit   = {LOCS{1'b0}};
        end
    end

    wire [WAYS-1:0] way_corr   = ECC ? ((v_corr & ~near_touch) | near_corr) : {WAYS{1'b0}};
    wire [WAYS-1:0] way_lost   = ECC ? ((v_lost & ~near_new[WAYS-1:0] & ~near_inv[WAYS-1:0]) |
                                        near_lost) : {WAYS{1'b0}};
    wire [WAYS-1:0] way_stored = (v_stored & ~near_new[WAYS-1:0] & ~near_inv[WAYS-1:0]) |
                                 near_stored;

    // ------------------------------------------------------------------------
    // Hit and member check
    // ------------------------------------------------------------------------
    function [LOCS-1:0] lowest;
        input [LOCS-1:0] bits;
        begin
            lowest = bits & (~bits + {{(LOCS-1){1'b0}}, 1'b1});
        end
    endfunction

    // A promoted replica can hold a key at several locations. The lookup
    // decides on the first of them alone and leaves the others in place,
    // because fields combined across copies can name a member of no pool.
    wire [LOCS-1:0]   hit_loc  = lowest(loc_hit);
    wire [LOCS-1:0]   loc_keep;

    reg  [ENT_W-1:0]   hit_entry;
    reg  [TICK_W-1:0]  hit_age;
    reg  [FTICK_W-1:0] hit_flowlet_age;
    reg  [ENT_W-1:0]   one_entry;

    always @(*) begin
        hit_entry       = {ENT_W{1'b0}};
        hit_age         = {TICK_W{1'b0}};
        hit_flowlet_age = {FTICK_W{1'b0}};
        for (location = 0; location < LOCS; location = location + 1) begin
            one_entry       = loc_entry[location*ENT_W +: ENT_W] & {ENT_W{hit_loc[location]}};
            hit_entry       = hit_entry | one_entry;
            hit_age         = hit_age |
                              (loc_age[location*TICK_W +: TICK_W] & {TICK_W{hit_loc[location]}});
            hit_flowlet_age = hit_flowlet_age |
                              (loc_flowlet_age[location*FTICK_W +: FTICK_W] & {FTICK_W{hit_loc[location]}});
        end
    end

    wire              hit_any     = |loc_hit;
    wire [SLOT_F-1:0] hit_member  = hit_entry[`STL_ENT_SLOT];
    wire              hit_closing = hit_entry[`STL_ENT_CLOSING];
    wire              hit_mark    = hit_entry[`STL_ENT_MARK];
    wire              hit_keep    = |(loc_keep & hit_loc);
    wire [SLOT_F-1:0] range_mask  = {SLOT_F{1'b1}} << size_log;
    wire              in_range    = (((hit_member ^ base) & range_mask) == {SLOT_F{1'b0}});
    wire              member_ok   = hit_keep && in_range;

    // ------------------------------------------------------------------------
    // Rules
    // ------------------------------------------------------------------------
    wire flowlet_mode = FTAB && (gap != {GAP_W{1'b0}});
    wire boundary     = (hit_flowlet_age > {{(FTICK_W-GAP_W){1'b0}}, gap}) ||
                        (hit_age[TICK_W-1:1] != {(TICK_W-1){1'b0}});
    wire sel_empty    = (upcnt == 13'd0) || (v_sel_status == `STL_STS_EMPTY);
    wire sel_limit    = !sel_empty && (v_sel_status == `STL_STS_LIMIT);
    wire sel_none     = sel_empty || sel_limit;

    wire rule_hit    = resolved && hit_any && member_ok;
    wire rule_rehome = resolved && hit_any && !member_ok;
    wire rule_miss   = resolved && !hit_any;
    wire empty       = (rule_rehome || rule_miss) && sel_empty;
    wire limit       = (rule_rehome || rule_miss) && sel_limit;
    wire selected    = (rule_rehome || rule_miss) && !sel_none;
    wire flowlet     = rule_hit && flowlet_mode && hit_mark && !fin && !reset_bit &&
                       boundary && !sel_none;
    wire kept        = rule_hit && !flowlet;
    wire delete      = (rule_hit || (rule_rehome && selected)) && reset_bit;
    wire rehome      = rule_rehome && selected && !reset_bit;
    wire insert      = FTAB && rule_miss && selected && !fin && !reset_bit;

    // A kept entry is rewritten to set its mark and stamp in a flowlet pool,
    // and to clear its mark in a normal pool
    wire closing_old = hit_closing;
    wire closing_new = fin ? 1'b1 : (syn ? 1'b0 : closing_old);
    wire stale_mark  = flowlet_mode ? (!hit_mark || (hit_flowlet_age != {FTICK_W{1'b0}})) :
                                      hit_mark;
    wire refresh     = kept && !reset_bit &&
                       ((closing_new != closing_old) || (hit_age != {TICK_W{1'b0}}) || stale_mark);

    wire [SLOT_F-1:0] sel_member = {{(SLOT_F-SLOT_W){1'b0}}, v_sel_slot};

    // ------------------------------------------------------------------------
    // Insert placement
    // ------------------------------------------------------------------------
    wire [LOCS-1:0] place_loc;
    wire            evict;
    wire [2:0]      victim;

    stl_sel_place u_place (
        .loc_valid (loc_valid),
        .loc_age   (loc_age),
        .place_loc (place_loc),
        .evict     (evict),
        .victim    (victim)
    );

    wire [SLOT_F-1:0] victim_member = loc_entry[victim*ENT_W + `STL_ENT_SLOT_LSB +: SLOT_F];
    wire [FP_W-1:0]   victim_fp     = loc_entry[victim*ENT_W + `STL_ENT_FP_LSB +: FP_W];
    wire              evicted       = insert && evict;

    // ------------------------------------------------------------------------
    // Sync op
    // ------------------------------------------------------------------------
    // The record's location is written with its flow state, the op's own
    // ticks and the mark clear, or cleared for an invalid record. A lost way
    // at the location is counted as lost first and is empty after that.
    wire [LOCS-1:0] sync_loc = v_ctx[`STL_CTX_SYNC_STASH] ?
                               {({{(STASH-1){1'b0}}, 1'b1} << bkt_a[`STL_STASH_W-1:0]), {WAYS{1'b0}}} :
                               {{STASH{1'b0}}, ({{(WAYS-1){1'b0}}, 1'b1} << sync_way)};
    wire            sync_held = |(loc_valid & sync_loc);
    wire            sync_added   = sync_op && sync_valid && !sync_held;
    wire            sync_removed = sync_op && !sync_valid && sync_held;
    wire [ENT_W-1:0] sync_entry  = {1'b0, op_ftick, 1'b1, v_ctx[`STL_CTX_SYNC_CLOSING],
                                    fp, sync_member, op_tick};

    reg  [SLOT_W-1:0] sync_old_member;

    always @(*) begin
        sync_old_member = {SLOT_W{1'b0}};
        for (location = 0; location < LOCS; location = location + 1) begin
            if (sync_loc[location]) begin
                sync_old_member = sync_old_member | loc_member[location*SLOT_W +: SLOT_W];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Scan op
    // ------------------------------------------------------------------------
    wire [LOCS-1:0] purge;
    wire [LOCS-1:0] closed;
    wire [LOCS-1:0] aged;

    // Live count requests of both kinds of operation
    stl_sel_conn #(
        .SLOT_W (SLOT_W)
    ) u_conn (
        .clk             (clk),
        .rst             (rst),
        .lookup          (lookup),
        .count_inc       (rehome || insert || flowlet || (sync_op && sync_valid)),
        .count_dec       (evicted || delete || rehome || flowlet || (sync_op && sync_held)),
        .evicted         (evicted),
        .victim          (victim),
        .hit_member      (hit_member[SLOT_W-1:0]),
        .sel_slot        (v_sel_slot),
        .sync_op         (sync_op),
        .sync_member     (sync_member[SLOT_W-1:0]),
        .sync_old_member (sync_old_member),
        .scan_op         (scan_op),
        .no_age          (no_age),
        .no_purge        (no_purge),
        .stash_index     (bkt_a[`STL_STASH_W-1:0]),
        .loc_valid       (loc_valid),
        .loc_member      (loc_member),
        .loc_closing     (loc_closing),
        .loc_age         (loc_age),
        .parity          (parity),
        .near_new        (near_key),
        .near_keep       (wb_keep_reg),
        .near_live       (wb_keep_live_reg),
        .keep_map0       (keep_map0),
        .keep_map1       (keep_map1),
        .loc_keep        (loc_keep),
        .idle_timeout    (idle_timeout),
        .close_timeout   (close_timeout),
        .purge           (purge),
        .closed          (closed),
        .aged            (aged),
        .conn_inc_valid  (conn_inc_valid),
        .conn_inc_slot   (conn_inc_slot),
        .conn_dec_valid  (conn_dec_valid),
        .conn_dec_slot   (conn_dec_slot),
        .conn_scan_valid (conn_scan_valid),
        .conn_scan_slot  (conn_scan_slot)
    );

    wire [LOCS-1:0] scan_delete = purge | closed | aged;

    function [3:0] count16;
        input [LOCS-1:0] bits;
        integer index;
        begin
            count16 = 4'd0;
            for (index = 0; index < LOCS; index = index + 1) begin
                count16 = count16 + {3'd0, bits[index]};
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // ECC reports
    // ------------------------------------------------------------------------
    wire            ecc_op      = ECC && (resolved || scan_op || sync_op);
    wire [WAYS-1:0] ecc_lost    = way_lost & {WAYS{ecc_op}};
    wire [WAYS-1:0] ecc_corr    = way_corr & {WAYS{ecc_op}};
    wire [WAYS-1:0] report      = (|ecc_lost) ? ecc_lost : ecc_corr;
    wire [LOCS-1:0] report_one  = lowest({8'd0, report});

    reg  [2:0]        report_way;
    reg  [CHK_W-1:0]  report_syndrome;

    always @(*) begin
        report_way      = 3'd0;
        report_syndrome = {CHK_W{1'b0}};
        for (location = 0; location < WAYS; location = location + 1) begin
            if (report_one[location]) begin
                report_way      = location[2:0];
                report_syndrome = near_new[location] ? view_inject_syndrome :
                                                       v_syndrome[location*CHK_W +: CHK_W];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Table writes
    // ------------------------------------------------------------------------
    // A restamp rewrites every valid entry it covers and does not remove
    // with the op's ticks, the ways through the scrub path and the stash
    // entry as a new entry of the same key.
    wire            write_new = refresh || rehome || insert || flowlet;
    wire [LOCS-1:0] cover_loc = {({{(STASH-1){1'b0}}, 1'b1} << bkt_a[`STL_STASH_W-1:0]), {WAYS{1'b1}}};
    wire [LOCS-1:0] stamp_loc = restamp_op ? (loc_valid & cover_loc & ~scan_delete &
                                              ~{{STASH{1'b0}}, ecc_lost}) : {LOCS{1'b0}};
    wire            stamp_new = |stamp_loc[LOCS-1:WAYS];
    wire [LOCS-1:0] look_loc  = !write_new ? {LOCS{1'b0}} : (insert ? place_loc : hit_loc);
    wire [LOCS-1:0] new_loc   = look_loc |
                                ((sync_op && sync_valid) ? sync_loc : {LOCS{1'b0}}) |
                                {stamp_loc[LOCS-1:WAYS], {WAYS{1'b0}}};
    wire [LOCS-1:0] inv_loc   = ((delete ? hit_loc : {LOCS{1'b0}}) | scan_delete |
                                 ((sync_op && !sync_valid) ? sync_loc : {LOCS{1'b0}}) |
                                 {8'd0, ecc_lost}) & ~new_loc;
    wire [WAYS-1:0] scrub     = ((scan_op || sync_op) ?
                                 (ecc_corr & ~inv_loc[WAYS-1:0] & ~new_loc[WAYS-1:0]) : {WAYS{1'b0}}) |
                                stamp_loc[WAYS-1:0];

    // Entries with the op's ticks as stamps
    function [ENT_W-1:0] stamped;
        input [ENT_W-1:0]   one;
        input [TICK_W-1:0]  last_seen;
        input [FTICK_W-1:0] stamp;
        begin
            stamped                  = one;
            stamped[`STL_ENT_TICK]   = last_seen;
            stamped[`STL_ENT_FSTAMP] = stamp;
        end
    endfunction

    reg [WAYS*ENT_W-1:0] scrub_data;
    reg [ENT_W-1:0]      stamp_entry;

    always @(*) begin
        for (location = 0; location < WAYS; location = location + 1) begin
            scrub_data[location*ENT_W +: ENT_W] = stamp_loc[location] ?
                stamped(loc_entry[location*ENT_W +: ENT_W], op_tick, op_ftick) :
                                  loc_entry[location*ENT_W +: ENT_W];
        end
        stamp_entry = {ENT_W{1'b0}};
        for (location = WAYS; location < LOCS; location = location + 1) begin
            if (cover_loc[location]) begin
                stamp_entry = stamped(loc_entry[location*ENT_W +: ENT_W], op_tick, op_ftick);
            end
        end
    end

    wire [SLOT_F-1:0] new_member = kept ? hit_member : sel_member;
    wire [ENT_W-1:0]  look_entry = {flowlet_mode, op_ftick, 1'b1, (insert ? 1'b0 : closing_new),
                                    fp, new_member, op_tick};
    wire [ENT_W-1:0]  new_entry  = sync_op ? sync_entry : (stamp_new ? stamp_entry : look_entry);
    wire              entry_load = write_new || (sync_op && sync_valid) || stamp_new;

    // Records leave for new flows, new members and closing changes only
    wire              new_changes = insert || (write_new && ((new_member != hit_member) ||
                                                             (closing_new != closing_old)));

    always @(posedge clk) begin
        if (rst) begin
            wb_new       <= {LOCS{1'b0}};
            wb_inv       <= {LOCS{1'b0}};
            wb_restamp   <= 1'b0;
            wb_scrub     <= {WAYS{1'b0}};
            wb_new_flow  <= 1'b0;
            wb_ecc_valid <= 1'b0;
            wb_ecc_corr  <= 4'd0;
        end else begin
            wb_new       <= FTAB ? new_loc : {LOCS{1'b0}};
            wb_inv       <= FTAB ? inv_loc : {LOCS{1'b0}};
            wb_restamp   <= restamp_op;
            wb_scrub     <= FTAB ? scrub : {WAYS{1'b0}};
            wb_new_flow  <= rehome || insert || (sync_op && sync_valid);
            wb_ecc_valid <= |report;
            wb_ecc_corr  <= count16({8'd0, ecc_corr});
        end
    end

    always @(posedge clk) begin
        if (v_valid) begin
            wb_bkt_a <= bkt_a;
            wb_bkt_b <= bkt_b;
        end
        // Builds without the table or without SECDED tie these off
        if (entry_load || !FTAB) begin
            wb_entry         <= FTAB ? new_entry : {ENT_W{1'b0}};
            wb_keep_reg      <= v_sel_keep;
            wb_keep_live_reg <= kept;
        end
        if ((|scrub) || !FTAB) begin
            wb_scrub_data <= FTAB ? scrub_data : {(WAYS*ENT_W){1'b0}};
        end
        if (!ECC) begin
            wb_ecc_data <= {`STL_EV_W{1'b0}};
        end else if (|report) begin
            wb_ecc_data                      <= {`STL_EV_W{1'b0}};
            wb_ecc_data[`STL_EV_TYPE]        <= (|ecc_lost) ? `STL_EVT_ECC_LOST : `STL_EVT_ECC_CORR;
            wb_ecc_data[`STL_EV_POOL]        <= scan ? 8'd0 : pool;
            wb_ecc_data[`STL_EV_LOC_SUB]     <= report_way[2];
            wb_ecc_data[`STL_EV_LOC_WAY]     <= report_way[1:0];
            wb_ecc_data[`STL_EV_LOC_INDEX]   <= {{(13-BKT_W){1'b0}}, (report_way[2] ? bkt_b : bkt_a)};
            wb_ecc_data[`STL_EV_SYNDROME]    <= report_syndrome;
        end
    end

    // ------------------------------------------------------------------------
    // Flow state changes
    // ------------------------------------------------------------------------
    stl_sel_chg #(
        .BKT_W (BKT_W)
    ) u_chg (
        .clk            (clk),
        .rst            (rst),
        .lookup         (lookup && FTAB),
        .scan_op        (scan_op),
        .walk_op        (walk_op),
        .sync_active    (sync_active),
        .walk_first     (v_ctx[`STL_CTX_WALK_FIRST]),
        .walk_last      (v_ctx[`STL_CTX_WALK_LAST]),
        .walk_gen       (v_ctx[`STL_CTX_WALK_GEN]),
        .bkt_a          (bkt_a),
        .bkt_b          (bkt_b),
        .loc_valid      (loc_valid),
        .loc_entry      (loc_entry),
        .lost_stored    (ecc_lost & way_stored),
        .new_loc        (new_loc),
        .new_entry      (new_entry),
        .new_changes    (new_changes),
        .inv_loc        (inv_loc),
        .chg_valid      (chg_valid),
        .chg_mask       (chg_mask),
        .chg_bkt_a      (chg_bkt_a),
        .chg_bkt_b      (chg_bkt_b),
        .chg_stash      (chg_stash),
        .chg_state      (chg_state),
        .chg_walk       (chg_walk),
        .chg_walk_first (chg_walk_first),
        .chg_walk_last  (chg_walk_last),
        .chg_walk_gen   (chg_walk_gen)
    );

    // ------------------------------------------------------------------------
    // Pool empty and pool full episodes
    // ------------------------------------------------------------------------
    reg  [N_POOLS-1:0] had_member_reg;
    reg  [N_POOLS-1:0] had_room_reg;
    wire [POOL_W-1:0]  pool_index = pool[POOL_W-1:0];
    wire               with_member = rule_hit || selected;
    wire               empty_event = empty && had_member_reg[pool_index];
    wire               full_event  = limit && had_room_reg[pool_index];

    always @(posedge clk) begin
        if (rst) begin
            had_member_reg <= {N_POOLS{1'b1}};
            had_room_reg   <= {N_POOLS{1'b1}};
        end else if (with_member) begin
            had_member_reg[pool_index] <= 1'b1;
            had_room_reg[pool_index]   <= 1'b1;
        end else if (empty) begin
            had_member_reg[pool_index] <= 1'b0;
        end else if (limit) begin
            had_room_reg[pool_index] <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Decision, events and counts
    // ------------------------------------------------------------------------
    wire [2:0] status = !pvalid    ? `STL_STS_NOPOOL :
                        kept       ? `STL_STS_HIT :
                        empty      ? `STL_STS_EMPTY :
                        limit      ? `STL_STS_LIMIT :
                                     v_sel_status;
    wire [SLOT_F-1:0] member = kept ? hit_member :
                               (selected || flowlet) ? sel_member : {SLOT_F{1'b0}};
    wire has_member = rule_hit || selected;

    always @(posedge clk) begin
        if (rst) begin
            dec_valid      <= 1'b0;
            ev_valid       <= 1'b0;
            pend_inc_valid <= 1'b0;
            cnt_valid      <= 1'b0;
            gcnt_inserted  <= 1'b0;
            gcnt_aged      <= 4'd0;
            gcnt_closed    <= 4'd0;
            gcnt_reset     <= 1'b0;
            gcnt_evicted   <= 1'b0;
            gcnt_ecc_lost  <= 4'd0;
            gcnt_purged    <= 4'd0;
            gcnt_scan      <= 1'b0;
            gcnt_sync_added   <= 1'b0;
            gcnt_sync_removed <= 1'b0;
            sop_done       <= 1'b0;
            sop_added      <= 1'b0;
            sop_removed    <= 1'b0;
            ecc_lost_any   <= 1'b0;
        end else begin
            dec_valid      <= lookup;
            ev_valid       <= rehome || evicted || empty_event || full_event;
            pend_inc_valid <= selected || flowlet;
            cnt_valid      <= lookup;
            gcnt_inserted  <= insert;
            gcnt_aged      <= count16(aged);
            gcnt_closed    <= count16(closed);
            gcnt_reset     <= delete;
            gcnt_evicted   <= evicted;
            gcnt_ecc_lost  <= count16({8'd0, ecc_lost & way_stored});
            gcnt_purged    <= count16(purge);
            gcnt_scan      <= scan_op;
            gcnt_sync_added   <= sync_added;
            gcnt_sync_removed <= sync_removed;
            sop_done       <= sync_op;
            sop_added      <= sync_added;
            sop_removed    <= sync_removed;
            ecc_lost_any   <= |(ecc_lost & way_stored);
        end
    end

    always @(posedge clk) begin
        if (lookup) begin
            dec_data                   <= {`STL_DEC_W{1'b0}};
            dec_data[`STL_DEC_MEMBER]  <= member;
            dec_data[`STL_DEC_HIT]     <= kept;
            dec_data[`STL_DEC_STATUS]  <= status;
            dec_data[`STL_DEC_EPOCH]   <= pvalid ? epoch : {`STL_EPOCH_W{1'b0}};
            dec_data[`STL_DEC_POOL]    <= pool;
            dec_data[`STL_DEC_SEQ]     <= seq;
            dec_data[`STL_DEC_REHOME]  <= rehome;
            dec_data[`STL_DEC_INSERT]  <= insert;
            dec_data[`STL_DEC_DELETE]  <= delete;
            dec_data[`STL_DEC_CLOSING] <= (rule_hit || rehome) && fin && !reset_bit;
            dec_data[`STL_DEC_FLOWLET] <= flowlet;

            pend_inc_slot <= v_sel_slot;
            cnt_pool      <= pool_index;
            cnt_slot      <= member[SLOT_W-1:0];
            cnt_flags     <= {limit,
                              flowlet,
                              has_member,
                              status == `STL_STS_EMPTY,
                              status == `STL_STS_FALLBACK,
                              rehome,
                              insert,
                              kept,
                              1'b1};

            ev_data <= {`STL_EV_W{1'b0}};
            if (rehome) begin
                ev_data[`STL_EV_TYPE]  <= `STL_EVT_REHOMED;
                ev_data[`STL_EV_POOL]  <= pool;
                ev_data[`STL_EV_SLOT]  <= hit_member;
                ev_data[`STL_EV_SLOT2] <= sel_member;
                ev_data[`STL_EV_FP]    <= fp;
            end else if (evicted) begin
                ev_data[`STL_EV_TYPE]      <= `STL_EVT_EVICTED;
                ev_data[`STL_EV_POOL]      <= pool;
                ev_data[`STL_EV_SLOT]      <= victim_member;
                ev_data[`STL_EV_SLOT2]     <= sel_member;
                ev_data[`STL_EV_LOC_SUB]   <= victim[2];
                ev_data[`STL_EV_LOC_WAY]   <= victim[1:0];
                ev_data[`STL_EV_LOC_INDEX] <= {{(13-BKT_W){1'b0}}, (victim[2] ? bkt_b : bkt_a)};
                ev_data[`STL_EV_FP]        <= victim_fp;
            end else begin
                ev_data[`STL_EV_TYPE] <= limit ? `STL_EVT_POOL_FULL : `STL_EVT_POOL_EMPTY;
                ev_data[`STL_EV_POOL] <= pool;
            end
        end
    end

endmodule
