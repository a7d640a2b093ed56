// ============================================================================
// stl_ingress_chk.sv : assertions of the lookup ingress
// ============================================================================
`include "stl_defs.vh"

module stl_ingress_chk #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB,
    parameter BKT_W    = `STL_DEF_BKT_W
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     s_lookup_tvalid,
    input  logic                     s_lookup_tready,
    input  logic                     init_done,
    input  logic                     ingress_init_done,
    input  logic                     credit_ok,
    input  logic [`STL_TICK_W-1:0]   tick,
    input  logic [`STL_FTICK_W-1:0]  ftick,
    input  logic [15:0]              scan_interval,
    input  logic [15:0]              scan_force,
    input  logic                     scan_req_valid,
    input  logic [BKT_W-1:0]         scan_req_index,
    input  logic                     scan_grant,
    input  logic [`STL_SCAN_FLAGS_W-1:0] scan_req_flags,
    input  logic                     scan_block,
    input  logic                     walk_running,
    input  logic                     slot_block,
    input  logic [15:0]              walk_intvl,
    input  logic                     lookup_hold,
    input  logic                     sop_valid,
    input  logic                     sop_ready,
    input  logic [`STL_SOP_W-1:0]    sop_data,
    input  logic                     lookup_accept,
    input  logic                     out_valid,
    input  logic [`STL_LOC_WAYS-1:0] out_ram_valid,
    input  logic [`STL_CTX_W-1:0]    out_ctx
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // A setting of SCAN_INTVL or SCAN_FORCE is checked from the fourth edge on
    localparam int SETTLE = 4;

    // Least clocks between two scan ops
    localparam int SPACING = 9;

    wire                    sync_take = sop_valid && sop_ready;
    wire [`STL_SLOC_W-1:0]  take_loc  = sop_data[`STL_SOP_LOC];
    wire [`STL_BKT_MAX_W-1:0] take_index = take_loc[`STL_SLOC_INDEX];

    // ------------------------------------------------------------------------
    // Reference pipeline
    // ------------------------------------------------------------------------
    logic [2:0]             issued;
    logic [2:0]             scanned;
    logic [2:0]             synced;
    logic [BKT_W-1:0]       index_pipe [3];
    logic [`STL_SCAN_FLAGS_W-1:0] flags_pipe [3];
    logic [`STL_SOP_W-1:0]  sop_pipe   [3];
    logic [`STL_TICK_W-1:0] tick_pipe  [3];
    logic [`STL_FTICK_W-1:0] ftick_pipe [3];
    logic [`STL_SEQ_W-1:0]  next_seq;

    always_ff @(posedge clk) begin
        if (rst) begin
            issued   <= '0;
            scanned  <= '0;
            synced   <= '0;
            next_seq <= '0;
        end else begin
            issued        <= {issued[1:0], lookup_accept || scan_grant || sync_take};
            scanned       <= {scanned[1:0], scan_grant || sync_take};
            synced        <= {synced[1:0], sync_take};
            flags_pipe[0] <= scan_grant ? scan_req_flags : '0;
            flags_pipe[1] <= flags_pipe[0];
            flags_pipe[2] <= flags_pipe[1];
            sop_pipe[0]   <= sop_data;
            sop_pipe[1]   <= sop_pipe[0];
            sop_pipe[2]   <= sop_pipe[1];
            index_pipe[0] <= sync_take ? BKT_W'(take_index) : scan_req_index;
            index_pipe[1] <= index_pipe[0];
            index_pipe[2] <= index_pipe[1];
            tick_pipe[0]  <= tick;
            tick_pipe[1]  <= tick_pipe[0];
            tick_pipe[2]  <= tick_pipe[1];
            ftick_pipe[1] <= ftick;
            ftick_pipe[2] <= ftick_pipe[1];
            if (out_valid && !out_ctx[`STL_CTX_SCAN]) begin
                next_seq <= next_seq + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Reference of the forced scan slots
    // ------------------------------------------------------------------------
    // quiet counts the edges since the last scan op. settled counts the
    // edges since SCAN_INTVL or SCAN_FORCE last changed, and a change seen
    // at this edge is caught by the compare in stable.
    int unsigned quiet;
    int unsigned settled;
    logic [15:0] interval_seen;
    logic [15:0] force_seen;
    logic        init_seen;

    always_ff @(posedge clk) begin
        if (rst) begin
            quiet         <= 32'hFFFF_FFFF;
            settled       <= 0;
            interval_seen <= scan_interval;
            force_seen    <= scan_force;
            init_seen     <= 1'b0;
        end else begin
            quiet         <= scan_grant ? 0 : (quiet == 32'hFFFF_FFFF ? quiet : quiet + 1);
            interval_seen <= scan_interval;
            force_seen    <= scan_force;
            init_seen     <= init_done;
            if (scan_interval != interval_seen || scan_force != force_seen) begin
                settled <= 0;
            end else if (settled < SETTLE) begin
                settled <= settled + 1;
            end
        end
    end

    wire [15:0] larger     = (scan_interval > scan_force) ? scan_interval : scan_force;
    wire [15:0] span       = (larger > 16'(SPACING)) ? larger : 16'(SPACING);
    wire        stable     = (settled >= SETTLE) && reset_seen &&
                             scan_interval == interval_seen && scan_force == force_seen;
    wire        force_on   = (HAS_FTAB != 0) && scan_interval != 16'd0 && scan_force != 16'd0;
    // A blocked scanner forces no slot, and a running walk forces its own at
    // max(9, WALK_INTVL)
    logic        walk_seen;
    logic        walk_free_seen;
    logic        block_seen;
    logic [16:0] walk_low;
    logic [16:0] walk_high;

    stl_chk_op_span #(
        .SPACING (SPACING)
    ) u_walk_span (
        .clk       (clk),
        .rst       (rst),
        .interval  (walk_intvl),
        .span_low  (walk_low),
        .span_high (walk_high),
        .stopped   ()
    );

    // The slot gate of a walk is decided a clock ahead with one place more
    always_ff @(posedge clk) begin
        walk_seen       <= !rst && walk_running;
        walk_free_seen  <= !rst && walk_running && !scan_block && !slot_block && init_done;
        block_seen      <= !rst && (scan_block || slot_block);
    end

    // For a few edges after a WALK_INTVL write a slot is due at the greater
    // spacing and may fall at the lesser
    wire        walk_due   = walk_free_seen && walk_running && (quiet >= walk_high - 1);
    wire        walk_may   = walk_free_seen && (quiet >= walk_low - 1);
    wire        forced     = force_on && init_seen && init_done && (quiet >= span - 1) &&
                             !block_seen;
    wire        held_off   = !rst && init_done && credit_ok && !s_lookup_tready && !lookup_hold;

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    ready_low_in_reset: assert property (@(posedge clk)
        rst |-> !s_lookup_tready);

    ready_needs_init_and_credit: assert property (@(posedge clk)
        s_lookup_tready |-> init_done && credit_ok);

    accept_is_handshake: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        lookup_accept == (s_lookup_tvalid && s_lookup_tready));

    grant_only_on_request: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant |-> init_done && !lookup_accept && !sync_take && !scan_block &&
                       (scan_req_valid || forced || walk_seen || !stable));

    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ingress_init_done |=> ingress_init_done);

    out_two_clocks_later: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid == issued[2]);

    scan_kind_kept: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid |-> out_ctx[`STL_CTX_SCAN] == scanned[2] && out_ctx[`STL_CTX_SYNC] == synced[2]);

    scan_flags_kept: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid |-> out_ctx[`STL_CTX_SCAN_FLAGS] == flags_pipe[2]);

    // A sync op carries its record's location and flow state, nothing else
    wire [`STL_SLOC_W-1:0] out_loc   = sop_pipe[2][`STL_SOP_LOC];
    wire [`STL_SF_W-1:0]   out_state = sop_pipe[2][`STL_SOP_STATE];

    sync_context: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_ctx[`STL_CTX_SYNC] |->
            out_ctx[`STL_CTX_SYNC_STASH]   == out_loc[`STL_SLOC_STASH] &&
            out_ctx[`STL_CTX_SYNC_SUB]     == out_loc[`STL_SLOC_SUB] &&
            out_ctx[`STL_CTX_SYNC_WAY]     == out_loc[`STL_SLOC_WAY] &&
            out_ctx[`STL_CTX_SYNC_VALID]   == out_state[`STL_SF_VALID] &&
            out_ctx[`STL_CTX_SYNC_CLOSING] == out_state[`STL_SF_CLOSING] &&
            out_ctx[`STL_CTX_SYNC_MEMBER]  == out_state[`STL_SF_MEMBER] &&
            out_ctx[`STL_CTX_FP]           == out_state[`STL_SF_FP] &&
            out_ctx[`STL_CTX_SEQ] == '0 && out_ctx[`STL_CTX_POOL] == '0 &&
            out_ctx[`STL_CTX_SCAN_FLAGS] == '0);

    sync_only_with_table: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_ready |-> HAS_FTAB != 0 && init_done && !lookup_accept);

    hold_stops_lookups: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        lookup_hold |-> !s_lookup_tready);

    // A forced slot blocks sync ops as it blocks lookups
    forced_slot_blocks_sync: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && (forced || walk_due) |-> !sop_ready);

    scan_context: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_ctx[`STL_CTX_SCAN] |->
            !out_ctx[`STL_CTX_PVALID] &&
            out_ctx[`STL_CTX_GAP] == '0 &&
            !out_ctx[`STL_CTX_KEY_DEPTH] && !out_ctx[`STL_CTX_KEY_ECN] &&
            out_ctx[`STL_CTX_GAIN] == '0 &&
            out_ctx[`STL_CTX_BKT_A] == `STL_BKT_MAX_W'(index_pipe[2]) &&
            out_ctx[`STL_CTX_BKT_B] == `STL_BKT_MAX_W'(index_pipe[2]));

    sequence_in_order: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && !out_ctx[`STL_CTX_SCAN] |-> out_ctx[`STL_CTX_SEQ] == next_seq);

    ram_valid_copies_agree: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_ram_valid == (HAS_FTAB != 0 ? {`STL_LOC_WAYS{out_valid}} : '0));

    // The flowlet tick comes from stl_age one clock late
    ticks_of_acceptance: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid |->
            out_ctx[`STL_CTX_TICK]  == (HAS_FTAB != 0 ? tick_pipe[2]  : '0) &&
            out_ctx[`STL_CTX_FTICK] == (HAS_FTAB != 0 ? ftick_pipe[2] : '0));

    gap_needs_pool: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && (!out_ctx[`STL_CTX_PVALID] || HAS_FTAB == 0) |-> out_ctx[`STL_CTX_GAP] == '0);

    // Forced scan slots
    forced_slot_taken: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && forced |-> !s_lookup_tready && (scan_grant || scan_block));

    // A forced slot of a walk always carries its walk op
    walk_slot_taken: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && walk_due |-> !s_lookup_tready && scan_grant);

    walk_slot_has_op: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_seen && walk_running && !s_lookup_tready && !lookup_hold && credit_ok && init_done |->
        scan_grant);

    held_off_only_when_forced: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && held_off |-> forced || walk_may);

    forced_never_twice: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && held_off |=> !held_off || !stable);

    no_force_without_setting: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && !force_on && !walk_seen |->
        s_lookup_tready == (init_done && credit_ok && !lookup_hold));

    // Holds for forced and requested scan ops, and while a setting changes
    scan_ops_spaced: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant |-> quiet >= SPACING - 1);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    scan_granted: cover property (@(posedge clk) disable iff (rst || !reset_seen) scan_grant);

    scan_refused_for_lookup: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_req_valid && lookup_accept);

    credit_stall: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        init_done && s_lookup_tvalid && !credit_ok);

    forced_slot_seen: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        stable && forced && s_lookup_tvalid);

    scan_op_at_spacing: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && quiet == SPACING - 1);

    forced_without_request: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        held_off && scan_grant && !scan_req_valid);

    sync_op_taken: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        sync_take);

    sync_blocked_by_force: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_valid && !sop_ready && held_off);

    walk_slot_forced: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_due && scan_grant && !scan_req_valid);

endmodule
