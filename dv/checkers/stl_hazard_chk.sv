// ============================================================================
// stl_hazard_chk.sv : ordering assertions of the flow table merge
// ============================================================================
`include "stl_defs.vh"

module stl_hazard_chk #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB,
    parameter SLOT_W   = `STL_DEF_SLOT_W,
    parameter BKT_W    = `STL_DEF_BKT_W
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic                                in_valid,
    input  logic [`STL_CTX_W-1:0]               in_ctx,
    input  logic                                in_need_sel,
    input  logic [2:0]                          in_sel_status,
    input  logic [SLOT_W-1:0]                   in_sel_slot,
    input  logic [(1<<SLOT_W)-1:0]              keep_map0,
    input  logic [(1<<SLOT_W)-1:0]              keep_map1,
    input  logic [`STL_TICK_W-1:0]              idle_timeout,
    input  logic [`STL_TICK_W-1:0]              close_timeout,
    input  logic [`STL_STASH*`STL_ENT_W-1:0]    view_stash,
    input  logic                                view_inject_lost,
    input  logic [BKT_W-1:0]                    wb_bkt_a,
    input  logic [BKT_W-1:0]                    wb_bkt_b,
    input  logic [`STL_LOC_N-1:0]               wb_new,
    input  logic [`STL_ENT_W-1:0]               wb_entry,
    input  logic [`STL_LOC_N-1:0]               wb_inv,
    input  logic [`STL_LOC_WAYS-1:0]            wb_scrub,
    input  logic [`STL_LOC_WAYS*`STL_ENT_W-1:0] wb_scrub_data,
    input  logic                                dec_valid,
    input  logic [`STL_DEC_W-1:0]               dec_data,
    input  logic [`STL_LOC_WAYS-1:0]            lost_stored,
    input  logic                                sync_active,
    input  logic                                chg_valid,
    input  logic [`STL_SQ_LANES-1:0]            chg_mask,
    input  logic [`STL_STASH_W-1:0]             chg_stash,
    input  logic [`STL_SQ_LANES*`STL_SF_W-1:0]  chg_state,
    input  logic                                sop_added,
    input  logic                                sop_removed,
    input  logic                                conn_inc_valid,
    input  logic [SLOT_W-1:0]                   conn_inc_slot,
    input  logic                                conn_dec_valid,
    input  logic [SLOT_W-1:0]                   conn_dec_slot
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int ENT_W   = `STL_ENT_W;
    localparam int ROW_W   = 4 * ENT_W;
    localparam int WAYS    = `STL_LOC_WAYS;
    localparam int LOCS    = `STL_LOC_N;
    localparam int BUCKETS = 1 << BKT_W;

    generate
        if (HAS_FTAB != 0) begin : g_check

            // ----------------------------------------------------------------
            // Reference table
            // ----------------------------------------------------------------
            logic                        exp_valid;
            logic [`STL_CTX_W-1:0]       exp_ctx;
            logic                        exp_need;
            logic                        exp_select;
            logic                        exp_hit;
            logic [`STL_SLOT_MAX_W-1:0]  exp_member;
            logic [2:0]                  exp_status;
            logic                        exp_rehome;
            logic                        exp_insert;
            logic                        exp_delete;
            logic                        exp_closing;
            logic                        exp_flowlet;
            logic [LOCS-1:0]             exp_new;
            logic [ENT_W-1:0]            exp_entry;
            logic [LOCS-1:0]             exp_inv;
            logic [WAYS*ENT_W-1:0]       exp_ways;
            logic [`STL_SQ_LANES-1:0]    exp_chg_mask;
            logic [`STL_STASH_W-1:0]     exp_chg_stash;
            logic [`STL_SQ_LANES*`STL_SF_W-1:0] exp_chg_state;
            logic                        exp_sync_added;
            logic                        exp_sync_removed;
            logic                        exp_sync_inc;
            logic [SLOT_W-1:0]           exp_sync_inc_slot;
            logic                        exp_sync_dec;
            logic [SLOT_W-1:0]           exp_sync_dec_slot;

            stl_hazard_ref #(
                .SLOT_W (SLOT_W),
                .BKT_W  (BKT_W)
            ) u_ref (
                .clk           (clk),
                .rst           (rst),
                .in_valid      (in_valid),
                .in_ctx        (in_ctx),
                .in_need_sel   (in_need_sel),
                .in_sel_status (in_sel_status),
                .in_sel_slot   (in_sel_slot),
                .keep_map0     (keep_map0),
                .keep_map1     (keep_map1),
                .idle_timeout  (idle_timeout),
                .close_timeout (close_timeout),
                .inject_lost   (view_inject_lost),
                .lost_stored   (lost_stored),
                .exp_valid     (exp_valid),
                .exp_ctx       (exp_ctx),
                .exp_need      (exp_need),
                .exp_select    (exp_select),
                .exp_hit       (exp_hit),
                .exp_member    (exp_member),
                .exp_status    (exp_status),
                .exp_rehome    (exp_rehome),
                .exp_insert    (exp_insert),
                .exp_delete    (exp_delete),
                .exp_closing   (exp_closing),
                .exp_flowlet   (exp_flowlet),
                .exp_new       (exp_new),
                .exp_entry     (exp_entry),
                .exp_inv       (exp_inv),
                .exp_ways      (exp_ways),
                .exp_chg_mask  (exp_chg_mask),
                .exp_chg_stash (exp_chg_stash),
                .exp_chg_state (exp_chg_state),
                .exp_sync_added (exp_sync_added),
                .exp_sync_removed (exp_sync_removed),
                .exp_sync_inc  (exp_sync_inc),
                .exp_sync_inc_slot (exp_sync_inc_slot),
                .exp_sync_dec  (exp_sync_dec),
                .exp_sync_dec_slot (exp_sync_dec_slot)
            );

            // Changes are captured only for operations written back while ACTIVE
            logic active_seen;

            always_ff @(posedge clk) begin
                active_seen <= !rst && sync_active;
            end

            logic exp_lookup;
            logic exp_sync;
            logic decision_same;
            logic scrub_same;
            logic state_same;

            always_comb begin
                exp_lookup    = exp_valid && !exp_ctx[`STL_CTX_SCAN];
                exp_sync      = exp_valid && exp_ctx[`STL_CTX_SCAN] && exp_ctx[`STL_CTX_SYNC];
                state_same    = 1'b1;
                for (int lane = 0; lane < `STL_SQ_LANES; lane++) begin
                    if (chg_mask[lane] &&
                        chg_state[lane*`STL_SF_W +: `STL_SF_W] != exp_chg_state[lane*`STL_SF_W +: `STL_SF_W]) begin
                        state_same = 1'b0;
                    end
                end
                decision_same = dec_data[`STL_DEC_HIT]     == exp_hit &&
                                dec_data[`STL_DEC_MEMBER]  == exp_member &&
                                dec_data[`STL_DEC_STATUS]  == exp_status &&
                                dec_data[`STL_DEC_REHOME]  == exp_rehome &&
                                dec_data[`STL_DEC_INSERT]  == exp_insert &&
                                dec_data[`STL_DEC_DELETE]  == exp_delete &&
                                dec_data[`STL_DEC_CLOSING] == exp_closing &&
                                dec_data[`STL_DEC_FLOWLET] == exp_flowlet;
                scrub_same = 1'b1;
                for (int way = 0; way < WAYS; way++) begin
                    if (wb_scrub[way] && wb_scrub_data[way*ENT_W +: ENT_W] != exp_ways[way*ENT_W +: ENT_W]) begin
                        scrub_same = 1'b0;
                    end
                end
            end

            // ----------------------------------------------------------------
            // Shadow of the way RAMs
            // ----------------------------------------------------------------
            logic [ROW_W-1:0] shadow_a [BUCKETS];
            logic [ROW_W-1:0] shadow_b [BUCKETS];

            always_ff @(posedge clk) begin
                if (rst) begin
                    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
                        shadow_a[bucket] <= '0;
                        shadow_b[bucket] <= '0;
                    end
                end else begin
                    for (int way = 0; way < 4; way++) begin
                        if (wb_new[way]) begin
                            shadow_a[wb_bkt_a][way*ENT_W +: ENT_W] <= wb_entry;
                        end else if (wb_inv[way]) begin
                            shadow_a[wb_bkt_a][way*ENT_W +: ENT_W] <= '0;
                        end
                        if (wb_new[4+way]) begin
                            shadow_b[wb_bkt_b][way*ENT_W +: ENT_W] <= wb_entry;
                        end else if (wb_inv[4+way]) begin
                            shadow_b[wb_bkt_b][way*ENT_W +: ENT_W] <= '0;
                        end
                    end
                end
            end

            // A new entry may share its key only with a location that the
            // same write clears
            logic [LOCS*ENT_W-1:0] held;
            logic                  duplicate;

            always_comb begin
                held      = {view_stash, shadow_b[wb_bkt_b], shadow_a[wb_bkt_a]};
                duplicate = 1'b0;
                for (int loc = 0; loc < LOCS; loc++) begin
                    if (!wb_new[loc] && !wb_inv[loc] &&
                        held[loc*ENT_W + `STL_ENT_VALID] &&
                        held[loc*ENT_W + `STL_ENT_FP_LSB +: `STL_FP_W] == wb_entry[`STL_ENT_FP]) begin
                        duplicate = 1'b1;
                    end
                end
            end

            // ----------------------------------------------------------------
            // Last flow given a new member
            // ----------------------------------------------------------------
            // The next lookup of the flow keeps that member unless it meets a
            // flowlet boundary of its own.
            logic                        last_new;
            logic [`STL_FP_W-1:0]        last_fp;
            logic [`STL_SLOT_MAX_W-1:0]  last_member;
            logic                        last_usable;

            // A new flow stored with an injected double error is meant to be lost
            // and is not followed.
            always_ff @(posedge clk) begin
                if (rst) begin
                    last_new <= 1'b0;
                end else if (exp_valid) begin
                    last_new <= dec_valid && !dec_data[`STL_DEC_DELETE] &&
                                (dec_data[`STL_DEC_INSERT] || dec_data[`STL_DEC_REHOME] ||
                                 dec_data[`STL_DEC_FLOWLET]) &&
                                !view_inject_lost;
                end
                if (exp_valid) begin
                    last_fp     <= exp_ctx[`STL_CTX_FP];
                    last_member <= dec_data[`STL_DEC_MEMBER];
                end
            end

            always_comb begin
                last_usable = exp_ctx[`STL_CTX_PVALID] &&
                              ((last_member ^ exp_ctx[`STL_CTX_BASE]) >> exp_ctx[`STL_CTX_SIZE_LOG]) == '0 &&
                              (exp_ctx[`STL_CTX_EPOCH] & 8'd1 ? keep_map1[last_member[SLOT_W-1:0]] :
                                                                keep_map0[last_member[SLOT_W-1:0]]);
            end

            // ----------------------------------------------------------------
            // Properties
            // ----------------------------------------------------------------
            decision_matches_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                dec_valid == exp_lookup && (!dec_valid || decision_same));

            writes_match_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                wb_new == exp_new && wb_inv == exp_inv && (wb_new == '0 || wb_entry == exp_entry));

            scrub_matches_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                exp_valid |-> scrub_same);

            selection_ready: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                exp_lookup && exp_select |-> exp_need);

            // A replica may hold a key twice while it is out of sync, and a
            // restamp keeps whatever it finds
            one_key_one_entry: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                wb_new != '0 && !exp_sync && !exp_ctx[`STL_CTX_RESTAMP] |-> !duplicate);

            // Every location whose flow state an operation changes, and no
            // other, is reported with the state it is left in
            changes_match_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                chg_mask == (active_seen ? exp_chg_mask : '0) &&
                (!chg_mask[`STL_SQ_LANES-1] || chg_stash == exp_chg_stash) && state_same);

            sync_counts_match_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                sop_added == exp_sync_added && sop_removed == exp_sync_removed);

            sync_live_counts: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                exp_sync |->
                conn_inc_valid == exp_sync_inc && (!conn_inc_valid || conn_inc_slot == exp_sync_inc_slot) &&
                conn_dec_valid == exp_sync_dec && (!conn_dec_valid || conn_dec_slot == exp_sync_dec_slot));

            same_flow_same_member: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                dec_valid && last_new && exp_ctx[`STL_CTX_FP] == last_fp && last_usable |->
                dec_data[`STL_DEC_FLOWLET] ||
                (dec_data[`STL_DEC_HIT] && dec_data[`STL_DEC_MEMBER] == last_member));

            // ----------------------------------------------------------------
            // Cover points
            // ----------------------------------------------------------------
            new_flow_hit_next: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                dec_valid && last_new && exp_ctx[`STL_CTX_FP] == last_fp && dec_data[`STL_DEC_HIT]);

            flowlet_started: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                dec_valid && dec_data[`STL_DEC_FLOWLET]);

            flowlet_kept_next: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                dec_valid && last_new && exp_ctx[`STL_CTX_FP] == last_fp && dec_data[`STL_DEC_HIT] &&
                exp_ctx[`STL_CTX_GAP] != '0);

            sync_written: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                exp_sync && wb_new != '0);

            sync_cleared: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                exp_sync && wb_inv != '0);

            walk_reported: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                chg_valid && chg_mask == '1);

            lost_way_dropped: cover property (@(posedge clk) disable iff (rst || !reset_seen)
                (wb_inv[WAYS-1:0] & ~exp_new[WAYS-1:0]) != '0 && exp_lookup && !exp_delete);

        end
    endgenerate

endmodule
