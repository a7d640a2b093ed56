// ============================================================================
// stl_sync_chk.sv : assertions of the state sync unit ports
// ============================================================================
`include "stl_defs.vh"

module stl_sync_chk #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB
) (
    input  logic                         clk,
    input  logic                         rst,
    input  logic                         init_done,
    input  logic [1:0]                   role,
    input  logic                         m_sync_tvalid,
    input  logic                         m_sync_tready,
    input  logic [`STL_SYNC_W-1:0]       m_sync_tdata,
    input  logic                         s_sync_tvalid,
    input  logic                         s_sync_tready,
    input  logic                         sop_valid,
    input  logic                         sop_ready,
    input  logic [`STL_SOP_W-1:0]        sop_data,
    input  logic                         ev_valid,
    input  logic                         ev_ready,
    input  logic [`STL_EV_W-1:0]         ev_data,
    input  logic                         lookup_hold,
    input  logic                         draining,
    input  logic [1:0]                   scan_mode,
    input  logic                         walk_start,
    input  logic                         walk_abort,
    input  logic [`STL_SCNT*32-1:0]      scnt_flat,
    input  logic [15:0]                  sync_timeout,
    input  logic                         walk_running,
    input  logic                         walk_room,
    input  logic                         scan_grant,
    input  logic [1:0]                   active_state,
    input  logic                         stalled,
    input  logic [`STL_SCNT-1:0]         count_pulse,
    input  logic                         ev_in0,
    input  logic                         ev_in1,
    input  logic [1:0]                   ev_lost,
    input  logic                         role_wr_valid
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // ------------------------------------------------------------------------
    // Reference CRC, one bit a step
    // ------------------------------------------------------------------------
    function automatic logic [15:0] record_crc(input logic [`STL_SR_BODY_W-1:0] body);
        logic [15:0] crc;
        logic        top;
        crc = `STL_SYNC_CRC_INIT;
        for (int i = `STL_SR_BODY_W - 1; i >= 0; i--) begin
            top = crc[15];
            crc = {crc[14:0], 1'b0};
            if (top ^ body[i]) begin
                crc = crc ^ `STL_SYNC_CRC_POLY;
            end
        end
        return crc;
    endfunction

    // ------------------------------------------------------------------------
    // Record stream out
    // ------------------------------------------------------------------------
    sync_out_low_in_reset: assert property (@(posedge clk)
        rst |-> !m_sync_tvalid);

    sync_out_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid && !m_sync_tready |=> m_sync_tvalid && $stable(m_sync_tdata));

    // A record newly offered at an edge after the role left ACTIVE would leave a discarded queue
    sync_out_new_only_active: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid && !$past(m_sync_tvalid && !m_sync_tready) &&
        m_sync_tdata[`STL_SR_KIND] != `STL_SRK_STATUS |-> role == `STL_ROLE_ACTIVE);

    sync_out_crc: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid |-> m_sync_tdata[`STL_SR_CRC] == record_crc(m_sync_tdata[`STL_SR_BODY]));

    sync_out_reserved_zero: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid |-> m_sync_tdata[175:128] == '0 && m_sync_tdata[7:6] == 2'b00);

    sync_out_kind_known: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid |-> m_sync_tdata[`STL_SR_KIND] inside {`STL_SRK_DATA, `STL_SRK_WALK_START,
                                                            `STL_SRK_WALK_END, `STL_SRK_HEARTBEAT,
                                                            `STL_SRK_STATUS});

    sync_out_empty_entry: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_tvalid && m_sync_tdata[`STL_SR_KIND] == `STL_SRK_DATA && !m_sync_tdata[`STL_SR_VALID] |->
            m_sync_tdata[127:50] == '0);

    // ------------------------------------------------------------------------
    // Record stream in
    // ------------------------------------------------------------------------
    sync_in_closed_in_reset: assert property (@(posedge clk)
        rst |-> !s_sync_tready);

    sync_in_closed_in_sweep: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !init_done |-> !s_sync_tready);

    // ------------------------------------------------------------------------
    // Sync ops and events
    // ------------------------------------------------------------------------
    sop_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sop_valid && !sop_ready |=> sop_valid && $stable(sop_data));

    event_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid && !ev_ready |=> ev_valid && $stable(ev_data));

    event_low_in_reset: assert property (@(posedge clk)
        rst |-> !ev_valid);

    event_type_sync: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid |-> ev_data[`STL_EV_TYPE] == `STL_EVT_SYNC && ev_data[`STL_EV_W-1:52] == '0);

    // The four places of the event FIFO, against a count of their own. Every
    // event that finds no place is reported as lost a clock later.
    localparam int EV_PLACES = 4;

    int unsigned ev_held;
    int unsigned ev_offered;
    int unsigned ev_dropped;
    int unsigned ev_dropped_last;

    always_comb begin
        ev_offered = 32'(ev_in0) + 32'(ev_in1);
        ev_dropped = (ev_offered > EV_PLACES - ev_held) ? ev_offered - (EV_PLACES - ev_held) : 0;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            ev_held         <= 0;
            ev_dropped_last <= 0;
        end else begin
            ev_held         <= ev_held + ev_offered - ev_dropped - 32'(ev_valid && ev_ready);
            ev_dropped_last <= ev_dropped;
        end
    end

    event_places_as_count: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_valid == (ev_held != 0));

    event_loss_reported: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !$past(rst) |-> 32'(ev_lost) == ev_dropped_last);

    // ------------------------------------------------------------------------
    // Walk stall
    // ------------------------------------------------------------------------
    // Clocks of a running walk with the gate closed since its start, its
    // last walk op or a change of SYNC_TIMEOUT. The stall reaches the state
    // machine two clocks after the count and the scanner a clock later.
    localparam int STALL_SLACK = 3;

    int unsigned closed_count;
    logic [15:0] timeout_seen;
    wire         stall_taken = count_pulse[`STL_SCNT_STALLS];
    wire [31:0]  stall_count = scnt_flat[`STL_SCNT_STALLS*32 +: 32];

    always_ff @(posedge clk) begin
        if (rst || walk_start || scan_grant || !walk_running || sync_timeout != timeout_seen) begin
            closed_count <= 0;
        end else if (!walk_room) begin
            closed_count <= closed_count + 1;
        end
        timeout_seen <= sync_timeout;
    end

    walk_wait_bounded: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_running && sync_timeout != 16'd0 && sync_timeout == timeout_seen |-> closed_count <= 32'(sync_timeout) + STALL_SLACK);

    stall_abandons_walk: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stall_taken |-> role == `STL_ROLE_ACTIVE && active_state == `STL_SS_WALK ##1
                        active_state == `STL_SS_OUT && walk_abort ##1 !walk_running);

    stall_holds_off: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stall_taken && !role_wr_valid |=> stalled);

    stall_needs_timeout: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stall_taken |-> $past(sync_timeout) != 16'd0);

    stall_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stall_taken && stall_count < 32'hFFFF_FFF0 |-> ##2 stall_count == $past(stall_count, 2) + 1);

    stalled_only_active: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stalled |-> role == `STL_ROLE_ACTIVE);

    // ------------------------------------------------------------------------
    // Roles
    // ------------------------------------------------------------------------
    role_known: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        role != 2'd3);

    standby_holds_lookups: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        role == `STL_ROLE_STANDBY |-> lookup_hold && scan_mode == 2'd1);

    // A standby promoted to ALONE holds lookups until its sync ops are decided
    alone_is_quiet: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        role == `STL_ROLE_ALONE |-> !walk_start && (draining || (!lookup_hold && !sop_valid)));

    generate
        if (HAS_FTAB == 0) begin : g_no_ftab
            no_role_without_table: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                role == `STL_ROLE_ALONE);

            no_record_without_table: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                !m_sync_tvalid && !sop_valid && !walk_start && !walk_abort);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    walk_stalled: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        stall_taken);

    sync_event_lost: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_lost != 2'd0);

    two_sync_events_lost: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev_lost == 2'd2);

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    genvar index;
    generate
        for (index = 0; index < `STL_SCNT; index++) begin : g_counter
            counter_never_falls: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                !$past(rst) |-> scnt_flat[index*32 +: 32] >= $past(scnt_flat[index*32 +: 32]));
        end
    endgenerate

endmodule
