// ============================================================================
// stl_sel_chg.v : flow state changes of each decided operation
// ============================================================================
`include "stl_defs.vh"

module stl_sel_chg #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  wire                                  clk,
    input  wire                                  rst,

    // Operation being decided
    input  wire                                  lookup,
    input  wire                                  scan_op,
    input  wire                                  walk_op,
    input  wire                                  sync_active,
    input  wire                                  walk_first,
    input  wire                                  walk_last,
    input  wire [7:0]                            walk_gen,
    input  wire [BKT_W-1:0]                      bkt_a,
    input  wire [BKT_W-1:0]                      bkt_b,

    // Locations before and the writes of the operation
    input  wire [`STL_LOC_N-1:0]                 loc_valid,
    input  wire [`STL_LOC_N*`STL_ENT_W-1:0]      loc_entry,
    input  wire [`STL_LOC_WAYS-1:0]              lost_stored,
    input  wire [`STL_LOC_N-1:0]                 new_loc,
    input  wire [`STL_ENT_W-1:0]                 new_entry,
    input  wire                                  new_changes,
    input  wire [`STL_LOC_N-1:0]                 inv_loc,

    output reg                                   chg_valid,
    output reg  [`STL_SQ_LANES-1:0]              chg_mask,
    output reg  [BKT_W-1:0]                      chg_bkt_a,
    output reg  [BKT_W-1:0]                      chg_bkt_b,
    output reg  [`STL_STASH_W-1:0]               chg_stash,
    output reg  [`STL_SQ_LANES*`STL_SF_W-1:0]    chg_state,
    output reg                                   chg_walk,
    output reg                                   chg_walk_first,
    output reg                                   chg_walk_last,
    output reg  [7:0]                            chg_walk_gen
);

    localparam WAYS  = `STL_LOC_WAYS;
    localparam STASH = `STL_STASH;
    localparam LOCS  = `STL_LOC_N;
    localparam ENT_W = `STL_ENT_W;
    localparam SF_W  = `STL_SF_W;
    localparam LANES = `STL_SQ_LANES;

    // ------------------------------------------------------------------------
    // Changed locations
    // ------------------------------------------------------------------------
    // A write changes its location when the operation says so, and an
    // invalidation when the location held a flow, a lost way included when
    // its stored valid bit reads one. Stamp rewrites and scrubs change none.
    wire [LOCS-1:0] held    = loc_valid | {{STASH{1'b0}}, lost_stored};
    wire [LOCS-1:0] changed = (new_loc & {LOCS{new_changes}}) | (inv_loc & held);

    // A scan op covers stash entry bkt_a mod 8
    wire [STASH-1:0] scan_entry = {{(STASH-1){1'b0}}, 1'b1} << bkt_a[`STL_STASH_W-1:0];

    wire [LANES-1:0] mask = walk_op ? {LANES{1'b1}} :
                                      {|changed[LOCS-1:WAYS], changed[WAYS-1:0]};

    // ------------------------------------------------------------------------
    // Flow state of each lane as the operation leaves it
    // ------------------------------------------------------------------------
    // Stamps and the flowlet mark are no part of the flow state
    function [SF_W-1:0] flow_state;
        input             valid;
        // verilator lint_off UNUSEDSIGNAL
        input [ENT_W-1:0] one;
        // verilator lint_on UNUSEDSIGNAL
        begin
            flow_state = {SF_W{1'b0}};
            if (valid) begin
                flow_state[`STL_SF_VALID]   = 1'b1;
                flow_state[`STL_SF_CLOSING] = one[`STL_ENT_CLOSING];
                flow_state[`STL_SF_FP]      = one[`STL_ENT_FP];
                flow_state[`STL_SF_MEMBER]  = one[`STL_ENT_SLOT];
            end
        end
    endfunction

    wire [LOCS-1:0] after_valid = new_loc | (loc_valid & ~inv_loc);

    // Stored state of each way and of the stash entry that a scan op covers.
    // A lookup changes at most one stash entry and either writes it or
    // empties it, so its stash lane never reads a stored state.
    reg [LANES*SF_W-1:0] old_state;
    integer              location;
    integer              entry;

    always @(*) begin
        for (location = 0; location < WAYS; location = location + 1) begin
            old_state[location*SF_W +: SF_W] = flow_state(1'b1, loc_entry[location*ENT_W +: ENT_W]);
        end
        old_state[WAYS*SF_W +: SF_W] = {SF_W{1'b0}};
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            if (scan_entry[entry]) begin
                old_state[WAYS*SF_W +: SF_W] = flow_state(1'b1, loc_entry[(WAYS+entry)*ENT_W +: ENT_W]);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Write-back register
    // ------------------------------------------------------------------------
    // Outside ACTIVE nothing here toggles. A lane's state, the buckets and
    // the stash index are read only under the mask.
    wire op = (lookup || scan_op) && sync_active;

    always @(posedge clk) begin
        if (rst) begin
            chg_valid      <= 1'b0;
            chg_mask       <= {LANES{1'b0}};
            chg_walk       <= 1'b0;
            chg_walk_first <= 1'b0;
            chg_walk_last  <= 1'b0;
        end else begin
            chg_valid      <= op;
            chg_mask       <= op ? mask : {LANES{1'b0}};
            chg_walk       <= walk_op && op;
            chg_walk_first <= walk_op && op && walk_first;
            chg_walk_last  <= walk_op && op && walk_last;
        end
    end

    // The lanes and the stash index are formed after the register, so the
    // decision ends at a few flip-flops and not at the enable and select of
    // every lane. These load on every op, because the mask is as late as
    // the decision.
    reg [SF_W-1:0]       new_state_reg;
    reg [LANES*SF_W-1:0] old_state_reg;
    reg [WAYS-1:0]       way_valid_reg;
    reg [WAYS-1:0]       way_new_reg;
    reg [STASH-1:0]      stash_valid_reg;
    reg [STASH-1:0]      stash_new_reg;
    reg [STASH-1:0]      stash_gone_reg;
    reg                  changes_reg;
    reg                  lookup_reg;

    always @(posedge clk) begin
        if (op) begin
            chg_bkt_a       <= bkt_a;
            chg_bkt_b       <= bkt_b;
            chg_walk_gen    <= walk_gen;
            new_state_reg   <= flow_state(1'b1, new_entry);
            old_state_reg   <= old_state;
            way_valid_reg   <= after_valid[WAYS-1:0];
            way_new_reg     <= new_loc[WAYS-1:0];
            stash_valid_reg <= after_valid[LOCS-1:WAYS];
            stash_new_reg   <= new_loc[LOCS-1:WAYS];
            stash_gone_reg  <= inv_loc[LOCS-1:WAYS] & held[LOCS-1:WAYS];
            changes_reg     <= new_changes;
            lookup_reg      <= lookup;
        end
    end

    // Stash entry of the record, the one a lookup changes or a scan op covers
    wire [STASH-1:0] stash_changed = (stash_new_reg & {STASH{changes_reg}}) | stash_gone_reg;
    wire [STASH-1:0] stash_cover   = {{(STASH-1){1'b0}}, 1'b1} << chg_bkt_a[`STL_STASH_W-1:0];
    wire [STASH-1:0] stash_pick    = lookup_reg ? stash_changed : stash_cover;

    reg stash_valid;
    reg stash_new;

    always @(*) begin
        chg_stash   = {`STL_STASH_W{1'b0}};
        stash_valid = 1'b0;
        stash_new   = 1'b0;
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            if (stash_pick[entry]) begin
                chg_stash   = chg_stash | entry[`STL_STASH_W-1:0];
                stash_valid = stash_valid_reg[entry];
                stash_new   = stash_new_reg[entry];
            end
        end
    end

    // Flow state of each lane
    wire [LANES-1:0] lane_valid = {stash_valid, way_valid_reg};
    wire [LANES-1:0] lane_new   = {stash_new, way_new_reg};
    integer          lane;

    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            chg_state[lane*SF_W +: SF_W] = !lane_valid[lane] ? {SF_W{1'b0}} :
                                           lane_new[lane] ? new_state_reg :
                                                            old_state_reg[lane*SF_W +: SF_W];
        end
    end

endmodule
