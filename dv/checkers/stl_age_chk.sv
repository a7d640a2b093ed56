// ============================================================================
// stl_age_chk.sv : assertions of the scanner's walks and scan modes
// ============================================================================
`include "stl_defs.vh"

module stl_age_chk #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          init_done,
    input  logic [15:0]                   scan_interval,
    input  logic [15:0]                   walk_intvl,
    input  logic                          walk_start,
    input  logic [7:0]                    walk_gen,
    input  logic                          walk_abort,
    input  logic                          walk_room,
    input  logic                          walk_slot_room,
    input  logic [1:0]                    scan_mode,
    input  logic                          walk_running,
    input  logic                          restamp_running,
    input  logic                          scan_req_valid,
    input  logic [`STL_SCAN_FLAGS_W-1:0]  scan_req_flags,
    input  logic                          scan_block,
    input  logic                          slot_block,
    input  logic                          scan_grant
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int PASS    = 1 << BKT_W;
    localparam int SPACING = 9;
    localparam int LAT     = `STL_LAT_DEFAULT;

    // Flags in context order
    localparam int F_WALK    = 0;
    localparam int F_FIRST   = 1;
    localparam int F_LAST    = 2;
    localparam int F_NO_AGE  = 11;
    localparam int F_NO_PURGE = 12;
    localparam int F_RESTAMP = 13;

    // ------------------------------------------------------------------------
    // Walk and restamp pass references
    // ------------------------------------------------------------------------
    logic        model_walk;
    int unsigned walk_count;
    logic [7:0]  model_gen;
    logic        model_restamp;
    int unsigned restamp_count;
    int unsigned restamp_tail;
    logic [1:0]  mode_seen;
    int unsigned since_grant;
    logic        walk_free_seen;
    logic        grant_in_walk;
    logic        grant_seen;
    logic        abandon_edge;

    wire restamp_request = scan_mode == `STL_SCAN_MODE_RESTAMP &&
                           mode_seen != `STL_SCAN_MODE_RESTAMP;

    always_ff @(posedge clk) begin
        if (rst) begin
            model_walk      <= 1'b0;
            walk_count      <= 0;
            model_gen       <= '0;
            model_restamp   <= 1'b0;
            restamp_count   <= 0;
            restamp_tail    <= 0;
            mode_seen       <= `STL_SCAN_MODE_NORMAL;
            since_grant     <= 0;
            walk_free_seen  <= 1'b0;
            grant_in_walk   <= 1'b0;
            grant_seen      <= 1'b0;
            abandon_edge    <= 1'b0;
        end else begin
            if (walk_start && init_done) begin
                model_walk <= 1'b1;
                walk_count <= 0;
                model_gen  <= walk_gen;
            end else if (walk_abort) begin
                model_walk <= 1'b0;
            end else if (scan_grant && model_walk) begin
                walk_count <= walk_count + 1;
                if (walk_count == PASS - 1) begin
                    model_walk <= 1'b0;
                end
            end

            // The pass ends once its last op has been decided
            if (scan_grant && model_restamp && restamp_count == PASS - 1) begin
                restamp_tail <= LAT;
            end else if (restamp_tail != 0) begin
                restamp_tail <= restamp_tail - 1;
            end
            if (scan_mode != `STL_SCAN_MODE_RESTAMP) begin
                model_restamp <= 1'b0;
            end else if (restamp_request) begin
                model_restamp <= 1'b1;
                restamp_count <= 0;
            end else if (scan_grant && model_restamp) begin
                restamp_count <= restamp_count + 1;
                if (restamp_count == PASS - 1) begin
                    model_restamp <= 1'b0;
                end
            end

            abandon_edge   <= model_walk && walk_abort && !(walk_start && init_done) &&
                              !(scan_grant && walk_count == PASS - 1);
            mode_seen      <= scan_mode;
            since_grant    <= scan_grant ? 1 : (since_grant < 32'hFFFF ? since_grant + 1 : since_grant);
            walk_free_seen <= walk_running && walk_slot_room && init_done;
            if (scan_grant) begin
                grant_in_walk <= walk_running;
                grant_seen    <= 1'b1;
            end
        end
    end

    // Walk op spacing, both values for a few edges after a WALK_INTVL write
    logic [16:0] span_low;
    logic [16:0] span_high;

    stl_chk_op_span #(
        .SPACING (SPACING)
    ) u_walk_span (
        .clk       (clk),
        .rst       (rst),
        .interval  (walk_intvl),
        .span_low  (span_low),
        .span_high (span_high),
        .stopped   ()
    );

    // Scan op spacing outside a walk, both values for a few edges after a
    // SCAN_INTVL write, and stopped while only zero may apply
    logic [16:0] scan_span_low;
    logic        scan_stopped;

    stl_chk_op_span #(
        .SPACING    (SPACING),
        .ZERO_STOPS (1'b1)
    ) u_scan_span (
        .clk       (clk),
        .rst       (rst),
        .interval  (scan_interval),
        .span_low  (scan_span_low),
        .span_high (),
        .stopped   (scan_stopped)
    );

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    walk_state: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_running == model_walk);

    walk_op_needs_room: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && walk_running |-> walk_room && !scan_block);

    blocked_without_room: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_block == (walk_running && !walk_room) && (!scan_block || !scan_req_valid));

    // The slot gate leaves one place more than the walk gate
    slot_gate: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        slot_block == (walk_running && !walk_slot_room) && (!walk_slot_room || walk_room));

    walk_flags: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant |->
            scan_req_flags[F_WALK] == model_walk &&
            scan_req_flags[F_FIRST] == (model_walk && walk_count == 0) &&
            scan_req_flags[F_LAST] == (model_walk && walk_count == PASS - 1) &&
            (!model_walk || scan_req_flags[10:3] == model_gen));

    // While a walk runs with room for its forced slots, an op leaves at
    // least every max(9, WALK_INTVL) clocks
    walk_paced: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_free_seen && walk_running && walk_room &&
        since_grant >= span_high |-> scan_grant);

    // and never sooner, SCAN_INTVL and SCAN_FORCE left aside
    walk_spaced: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_running && grant_in_walk && scan_grant |->
        since_grant >= span_low);

    // Outside a walk every scan op, forced slots, a standby's and restamp
    // ops included, comes at least max(SCAN_INTVL, 9) edges after the
    // previous scan op of any kind
    scan_spaced: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && !walk_running && !abandon_edge && grant_seen && !scan_stopped |->
        since_grant >= scan_span_low);

    // and with SCAN_INTVL at zero none is requested or issued, so the
    // restamp pass waits for a walk or a nonzero interval
    scan_stopped_unrequested: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !walk_running && !abandon_edge && scan_stopped |-> !scan_req_valid);

    scan_stopped_ungranted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !walk_running && !abandon_edge && scan_stopped |-> !scan_grant);

    // The same rules at the edge after a walk was abandoned, named apart so
    // that an op left over from the walk is told from other faults
    scan_after_abandon: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        abandon_edge && !walk_running |->
        (scan_stopped ? !scan_req_valid && !scan_grant :
                        !scan_grant || !grant_seen || since_grant >= scan_span_low));

    // A standby's scan ops neither age, close nor purge, and a restamp op
    // neither ages nor closes
    standby_scrubs_only: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && mode_seen == `STL_SCAN_MODE_STANDBY && !model_restamp |->
        scan_req_flags[F_NO_AGE] && scan_req_flags[F_NO_PURGE]);

    restamp_flags: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant |-> scan_req_flags[F_RESTAMP] == model_restamp &&
                       (!model_restamp || (scan_req_flags[F_NO_AGE] && !scan_req_flags[F_NO_PURGE])));

    normal_scan_ages: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && mode_seen == `STL_SCAN_MODE_NORMAL && !model_restamp &&
        !(model_walk && scan_interval == 16'd0) |->
        !scan_req_flags[F_NO_AGE] && !scan_req_flags[F_NO_PURGE]);

    walk_without_interval: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && model_walk && scan_interval == 16'd0 |-> scan_req_flags[F_NO_AGE]);

    restamp_span: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        restamp_running == (restamp_request || model_restamp || restamp_tail != 0));

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    walk_ended: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && model_walk && walk_count == PASS - 1);

    walk_held_for_room: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_block);

    restamp_ended: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        $fell(restamp_running));

    restamp_at_interval: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        scan_grant && model_restamp && !walk_running && scan_span_low > 17'(SPACING) && !scan_stopped);

endmodule
