// ============================================================================
// stl_load_chk.sv : assertions of the load banks and member maps
// ============================================================================
`include "stl_defs.vh"

module stl_load_chk #(
    parameter SLOT_W      = `STL_DEF_SLOT_W,
    parameter POOL_W      = `STL_DEF_POOL_W,
    parameter CLEAR_DELAY = 0
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    load_init_done,
    input  logic [(1<<SLOT_W)-1:0]  up_map0,
    input  logic [(1<<SLOT_W)-1:0]  up_map1,
    input  logic [(1<<SLOT_W)-1:0]  keep_map0,
    input  logic [(1<<SLOT_W)-1:0]  keep_map1,
    input  logic                    pend_inc_valid,
    input  logic [SLOT_W-1:0]       pend_inc_slot,
    input  logic                    inc_valid,
    input  logic                    inc_gen,
    input  logic                    inc_zero0,
    input  logic                    inc_zero1,
    input  logic [`STL_PEND_W-1:0]  inc_young,
    input  logic [`STL_PEND_W-1:0]  inc_raised,
    input  logic [`STL_PEND_W-1:0]  inc_half0,
    input  logic [`STL_PEND_W-1:0]  inc_half1,
    input  logic [`STL_PEND_W-1:0]  inc_sum,
    input  logic [3:0]              clear_valid,
    input  logic [4*SLOT_W-1:0]     clear_slot,
    input  logic [(1<<SLOT_W)-1:0]  clear_vec,
    input  logic [(1<<SLOT_W)-1:0]  wipe_vec,
    input  logic [(1<<SLOT_W)-1:0]  zero_use,
    input  logic [(1<<SLOT_W)-1:0]  gen,
    input  logic [(1<<SLOT_W)-1:0]  zero0,
    input  logic [(1<<SLOT_W)-1:0]  zero1,
    input  logic                    tel_wr_valid,
    input  logic                    tel_wr_ready,
    input  logic                    tel_wr_kind,
    input  logic [SLOT_W-1:0]       tel_wr_slot,
    input  logic                    tel_wr_load_en,
    input  logic [`STL_LOAD_W-1:0]  tel_wr_load,
    input  logic                    tel_wr_ecn_en,
    input  logic                    tel_wr_fresh,
    input  logic                    tel_wr_retire,
    input  logic                    tel_wr_pclear,
    input  logic [(1<<SLOT_W)-1:0]  stale_map,
    input  logic [(1<<SLOT_W)-1:0]  load_zero,
    input  logic                    slot_reset,
    input  logic [SLOT_W-1:0]       slot_reset_slot,
    input  logic                    tree_upd_valid,
    input  logic [POOL_W-1:0]       tree_upd_pool,
    input  logic                    tree_upd_root_en,
    input  logic [`STL_LEVEL_W-1:0] tree_upd_level,
    input  logic [`STL_TVAL_W-1:0]  tree_upd_value
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int INIT_LIMIT  = (1 << SLOT_W) + 64;

    // A record write is cleared at most this many clocks after it arrives
    localparam int CLEAR_LIMIT = 3 + CLEAR_DELAY;
    localparam int OPEN_MAX    = 8;

    // ------------------------------------------------------------------------
    // Reference counters and open clears
    // ------------------------------------------------------------------------
    int   init_clocks;
    logic tel_record;
    logic tel_clear;
    logic inc_cleared;

    // Record writes whose pending clear has not landed yet
    logic              open_valid [OPEN_MAX];
    logic [SLOT_W-1:0] open_slot  [OPEN_MAX];
    int                open_age   [OPEN_MAX];
    logic              clear_unmatched;
    logic              clear_overdue;

    // Only a write that retires or clears pending counts opens an entry
    assign tel_record = tel_wr_valid && tel_wr_ready && (tel_wr_kind == `STL_TW_ACCEPT);
    assign tel_clear  = tel_record && (tel_wr_retire || tel_wr_pclear);

    always_comb begin
        inc_cleared = 1'b0;
        for (int k = 0; k < 4; k++) begin
            if (clear_valid[k] && (clear_slot[k*SLOT_W +: SLOT_W] == pend_inc_slot)) begin
                inc_cleared = 1'b1;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            init_clocks <= 0;
        end else if (!load_init_done) begin
            init_clocks <= init_clocks + 1;
        end
    end

    // Scratch copies of the open list, rebuilt every clock
    logic              scan_valid [OPEN_MAX];
    int                scan_age   [OPEN_MAX];
    logic [SLOT_W-1:0] scan_slot  [OPEN_MAX];
    logic              scan_unmatched;
    logic              scan_overdue;
    int                pick;

    always_comb begin
        for (int e = 0; e < OPEN_MAX; e++) begin
            scan_valid[e] = open_valid[e];
            scan_age[e]   = open_age[e] + 1;
            scan_slot[e]  = open_slot[e];
        end

        // The write of this clock opens an entry first, since its own clear
        // may land in the same clock
        if (tel_clear) begin
            pick = -1;
            for (int e = 0; e < OPEN_MAX; e++) begin
                if (!scan_valid[e] && pick < 0) begin
                    pick = e;
                end
            end
            if (pick >= 0) begin
                scan_valid[pick] = 1'b1;
                scan_age[pick]   = 0;
                scan_slot[pick]  = tel_wr_slot;
            end
        end

        // Each clear closes the oldest open write of its slot
        scan_unmatched = 1'b0;
        for (int k = 0; k < 4; k++) begin
            if (clear_valid[k]) begin
                pick = -1;
                for (int e = 0; e < OPEN_MAX; e++) begin
                    if (scan_valid[e] && (scan_slot[e] == clear_slot[k*SLOT_W +: SLOT_W]) &&
                        (pick < 0 || scan_age[e] > scan_age[pick])) begin
                        pick = e;
                    end
                end
                if (pick >= 0) begin
                    scan_valid[pick] = 1'b0;
                end else begin
                    scan_unmatched = 1'b1;
                end
            end
        end

        scan_overdue = 1'b0;
        for (int e = 0; e < OPEN_MAX; e++) begin
            if (scan_valid[e] && scan_age[e] >= CLEAR_LIMIT) begin
                scan_overdue = 1'b1;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            clear_unmatched <= 1'b0;
            clear_overdue   <= 1'b0;
            for (int e = 0; e < OPEN_MAX; e++) begin
                open_valid[e] <= 1'b0;
                open_age[e]   <= 0;
                open_slot[e]  <= '0;
            end
        end else begin
            clear_unmatched <= scan_unmatched;
            clear_overdue   <= scan_overdue;
            for (int e = 0; e < OPEN_MAX; e++) begin
                open_valid[e] <= scan_valid[e];
                open_age[e]   <= scan_age[e];
                open_slot[e]  <= scan_slot[e];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Retires since the last increment write, per slot
    // ------------------------------------------------------------------------
    // A write in the clock of a retire holds the row from before it, so the
    // retire still counts afterwards.
    logic [(1<<SLOT_W)-1:0] retired_once;
    logic [(1<<SLOT_W)-1:0] retired_twice;
    logic                   release_repeat;

    always_ff @(posedge clk) begin
        if (rst) begin
            retired_once  <= '0;
            retired_twice <= '0;
        end else begin
            retired_once  <= clear_vec | wipe_vec | (retired_once & ~zero_use);
            retired_twice <= wipe_vec | (clear_vec & retired_once & ~zero_use) |
                             (retired_twice & ~zero_use);
        end
    end

    always_comb begin
        release_repeat = 1'b0;
        for (int k = 0; k < 4; k++) begin
            for (int l = k + 1; l < 4; l++) begin
                if (clear_valid[k] && clear_valid[l] &&
                    (clear_slot[k*SLOT_W +: SLOT_W] == clear_slot[l*SLOT_W +: SLOT_W])) begin
                    release_repeat = 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Initialization
    // ------------------------------------------------------------------------
    init_within_bound: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        init_clocks <= INIT_LIMIT);

    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        load_init_done |=> load_init_done);

    no_telemetry_before_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !load_init_done |-> !tel_wr_ready);

    // ------------------------------------------------------------------------
    // Telemetry writes and pending increments
    // ------------------------------------------------------------------------
    telemetry_never_waits: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_wr_valid && load_init_done |-> tel_wr_ready);

    increment_always_taken: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        pend_inc_valid && load_init_done |=> inc_valid);

    clear_then_increment: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        pend_inc_valid && load_init_done && inc_cleared |=>
            (inc_gen ? inc_zero1 : inc_zero0) && (inc_raised == `STL_PEND_W'(1)));

    increment_saturates: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        inc_valid |-> (inc_raised == ((&inc_young) ? inc_young : inc_young + 1'b1)));

    sum_saturates: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        inc_valid |-> (inc_sum >= inc_half0) && (inc_sum >= inc_half1) &&
                      ((inc_sum == 8'hFF) || ({1'b0, inc_sum} == {1'b0, inc_half0} + {1'b0, inc_half1})));

    // ------------------------------------------------------------------------
    // Pending clears of records
    // ------------------------------------------------------------------------
    clear_follows_write: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !clear_unmatched);

    clear_within_bound: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !clear_overdue);

    release_slots_differ: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !release_repeat);

    retire_empties_young: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (retired_once & ~((gen & zero1) | (~gen & zero0))) == '0);

    two_retires_empty_both: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (retired_twice & ~(zero0 & zero1)) == '0);

    // ------------------------------------------------------------------------
    // Stale marks and value flags of record writes
    // ------------------------------------------------------------------------
    // A record write clears the mark exactly when it is in its pool's key,
    // and a write of either value ends the zero flag of a slot reset unless
    // a reset of the same slot lands with it.
    logic [SLOT_W-1:0] tel_slot_q;
    logic              tel_stale_q;
    logic              tel_fresh_q;

    always_ff @(posedge clk) begin
        tel_slot_q  <= tel_wr_slot;
        tel_stale_q <= stale_map[tel_wr_slot];
        tel_fresh_q <= tel_wr_fresh;
    end

    fresh_clears_stale: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_record |=> stale_map[tel_slot_q] == (tel_stale_q && !tel_fresh_q));

    value_write_ends_zero: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_record && (tel_wr_load_en || tel_wr_ecn_en) &&
        !(slot_reset && slot_reset_slot == tel_wr_slot) |=> !load_zero[tel_slot_q]);

    // ------------------------------------------------------------------------
    // Maps and tree updates
    // ------------------------------------------------------------------------
    up_implies_keep: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ((up_map0 & ~keep_map0) == '0) && ((up_map1 & ~keep_map1) == '0));

    tree_update_after_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tree_upd_valid |-> load_init_done);

    tree_update_fields: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tree_upd_valid |->
            (tree_upd_value[`STL_TVAL_W-1 -: `STL_CLASS_W] != 2'd3) &&
            (tree_upd_level <= SLOT_W) &&
            (tree_upd_root_en || (tree_upd_level == '0 && tree_upd_pool == '0)));

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    clear_meets_increment: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        pend_inc_valid && inc_cleared);

    four_clears_at_once: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        &clear_valid);

    increment_back_to_back: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        pend_inc_valid ##1 pend_inc_valid && $stable(pend_inc_slot));

    two_retires_between_increments: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        (clear_vec & retired_once & ~zero_use) != '0);

    reseed_wipes_slot: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        (clear_vec & wipe_vec) != '0);

    record_out_of_key: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_record && !tel_wr_fresh && (tel_wr_load_en || tel_wr_ecn_en));

    ecn_written: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_record && tel_wr_ecn_en);

endmodule
