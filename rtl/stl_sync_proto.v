// ============================================================================
// stl_sync_proto.v : active and standby protocol state machines
// ============================================================================
`include "stl_defs.vh"

module stl_sync_proto #(
    parameter HAS_FTAB     = `STL_DEF_HAS_FTAB,
    parameter DRAIN_CLOCKS = 19
) (
    input  wire                   clk,
    input  wire                   rst,

    input  wire [1:0]             role,
    input  wire                   role_write,
    input  wire                   role_wr_valid,
    input  wire [1:0]             role_new,
    input  wire                   walk_req,
    input  wire [15:0]            sync_timeout,

    input  wire                   rec_valid,
    input  wire [3:0]             rec_kind,
    input  wire [1:0]             rec_state,
    input  wire [15:0]            rec_seq,
    input  wire [7:0]             rec_gen,
    input  wire [31:0]            rec_geom,
    input  wire                   rec_crc_ok,
    input  wire                   rec_kind_ok,
    input  wire                   rec_range_ok,
    input  wire                   rec_geom_ok,

    input  wire                   drop,
    input  wire                   end_loaded,
    input  wire [15:0]            next_seq,
    input  wire [15:0]            last_sent_seq,
    input  wire                   ecc_lost,
    input  wire                   sop_empty,
    input  wire                   restamp_running,
    input  wire                   walk_running,
    input  wire                   walk_room,
    input  wire                   scan_grant,
    input  wire                   sent,

    output wire [1:0]             active_state,
    output wire [7:0]             active_gen,
    output wire [1:0]             standby_state,
    output wire [7:0]             standby_gen,
    output wire [15:0]            standby_seq,
    output wire                   refused,
    output wire [31:0]            peer_geom,
    output wire                   promoted,
    output wire [1:0]             promo_state,
    output wire                   draining,
    output wire                   stalled,

    output wire                   sop_push,
    output wire                   status_now,
    output wire                   lookup_hold,
    output wire [1:0]             scan_mode,
    output wire                   walk_start,
    output wire [7:0]             walk_gen,
    output wire                   walk_abort,

    output wire [`STL_SCNT-1:0]   count_pulse,

    output wire                   rec_event,
    output wire [3:0]             rec_event_cause,
    output wire [15:0]            rec_event_seq,
    output wire [1:0]             rec_event_state,
    output wire [7:0]             rec_event_gen,
    output wire                   state_event,
    output wire [3:0]             state_event_cause,
    output wire [15:0]            state_event_seq,
    output wire [3:0]             state_event_kind,
    output wire [1:0]             event_role,
    output wire [1:0]             event_state,
    output wire [7:0]             event_gen
);

    // ------------------------------------------------------------------------
    // State registers
    // ------------------------------------------------------------------------
    reg  [1:0]  act_state_reg;
    reg  [7:0]  act_gen_reg;
    reg  [1:0]  sby_state_reg;
    reg  [7:0]  sby_gen_reg;
    reg         expect_valid_reg;
    reg  [15:0] expect_seq_reg;
    reg  [15:0] accepted_seq_reg;
    reg  [15:0] silence_reg;
    reg         timed_out_reg;
    reg         refused_reg;
    reg  [31:0] peer_geom_reg;
    reg         promoted_reg;
    reg  [1:0]  promo_state_reg;
    reg         draining_reg;
    reg  [5:0]  drain_left_reg;
    reg         restamp_reg;
    reg         restamp_seen_reg;
    reg         walk_start_reg;
    reg         walk_abort_reg;
    reg  [15:0] stall_count_reg;
    reg         stall_reg;
    reg         stalled_reg;

    wire is_alone   = (role == `STL_ROLE_ALONE);
    wire is_active  = (role == `STL_ROLE_ACTIVE);
    wire is_standby = (role == `STL_ROLE_STANDBY);

    wire kind_status = (rec_kind == `STL_SRK_STATUS);
    wire kind_start  = (rec_kind == `STL_SRK_WALK_START);
    wire kind_end    = (rec_kind == `STL_SRK_WALK_END);
    wire kind_data   = (rec_kind == `STL_SRK_DATA);

    // ------------------------------------------------------------------------
    // Record checks in order
    // ------------------------------------------------------------------------
    reg       discard;
    reg [3:0] discard_cause;
    reg       refuse;

    always @(*) begin
        discard       = 1'b1;
        discard_cause = `STL_SEC_UNEXPECTED;
        refuse        = 1'b0;
        if ((HAS_FTAB == 0) || is_alone || refused_reg) begin
            discard_cause = `STL_SEC_UNEXPECTED;
        end else if (!rec_crc_ok) begin
            discard_cause = `STL_SEC_BAD_CRC;
        end else if (!rec_kind_ok) begin
            discard_cause = `STL_SEC_BAD_KIND;
        end else if (!rec_range_ok) begin
            discard_cause = `STL_SEC_BAD_RANGE;
        end else if ((is_active && !kind_status) || (is_standby && kind_status)) begin
            discard_cause = `STL_SEC_UNEXPECTED;
        end else if (!rec_geom_ok) begin
            discard_cause = `STL_SEC_REFUSED;
            refuse        = 1'b1;
        end else begin
            discard = 1'b0;
        end
        discard = discard && rec_valid;
        refuse  = refuse && rec_valid;
    end

    wire good         = rec_valid && !discard;
    wire good_status  = good && is_active;
    wire good_active  = good && is_standby;
    wire gap          = good_active && expect_valid_reg && (rec_seq != expect_seq_reg);
    wire gap_out      = gap && (sby_state_reg != `STL_SS_OUT);

    // A gap takes effect before the record's own rule
    wire [1:0] gap_state = gap ? `STL_SS_OUT : sby_state_reg;

    // WALK_END that closes the walk being followed, else discarded
    wire end_closes   = (gap_state == `STL_SS_WALK) && (sby_gen_reg == rec_gen);
    wire end_refused  = good_active && kind_end && !end_closes;

    // ------------------------------------------------------------------------
    // Timeout and drain timers
    // ------------------------------------------------------------------------
    wire timeout_fire = is_standby && (sync_timeout != 16'd0) && (silence_reg >= sync_timeout) &&
                        !timed_out_reg;

    // ------------------------------------------------------------------------
    // Walk stall
    // ------------------------------------------------------------------------
    // Counts the clocks of a running walk with the queue gate closed, from
    // its start or its last walk op. The stall is registered, so it is
    // masked in the clock of a walk start, which may belong to a new walk,
    // and is not raised again while its abort is on its way to the scanner.
    wire stall_due = walk_running && (sync_timeout != 16'd0) && (stall_count_reg >= sync_timeout) &&
                     !scan_grant && !walk_start_reg && !walk_abort_reg && !stall_reg;
    wire stall     = stall_reg && !walk_start_reg;

    always @(posedge clk) begin
        if (rst || walk_start_reg || scan_grant || stall_due) begin
            stall_count_reg <= 16'd0;
        end else if (walk_running && !walk_room && (stall_count_reg != 16'hFFFF)) begin
            stall_count_reg <= stall_count_reg + 16'd1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            stall_reg <= 1'b0;
        end else begin
            stall_reg <= stall_due;
        end
    end

    // ------------------------------------------------------------------------
    // Active side
    // ------------------------------------------------------------------------
    // Rules in priority order: role write, new walk, drop, WALK_END leaving,
    // STATUS confirming the walk. Each rule sets the state and its cause.
    wire status_out     = good_status && (rec_state == `STL_SS_OUT);
    wire status_in_sync = good_status && (rec_state == `STL_SS_IN_SYNC);
    wire other_walk     = (act_state_reg == `STL_SS_WALK) && (act_gen_reg != rec_gen);
    wire walk_by_status = status_out && !other_walk && !stalled_reg;
    wire walk_by_host   = is_active && walk_req;
    wire role_change    = role_write && (role_new != role);
    wire promote        = role_change && is_standby;
    wire enter_active   = role_write && (role_new == `STL_ROLE_ACTIVE) && !is_active;

    reg  [1:0] act_state_next;
    reg  [7:0] act_gen_next;
    reg  [3:0] act_cause;
    reg        act_walk_start;
    reg        act_walk_abort;
    reg        act_walks;
    reg        act_stalled;

    always @(*) begin
        act_state_next = act_state_reg;
        act_gen_next   = act_gen_reg;
        act_cause      = `STL_SEC_WALK;
        act_walk_start = 1'b0;
        act_walk_abort = 1'b0;
        act_walks      = 1'b0;
        act_stalled    = 1'b0;

        if (enter_active) begin
            act_state_next = `STL_SS_OUT;
            act_cause      = `STL_SEC_ROLE;
        end else if (is_active && (walk_by_host || walk_by_status)) begin
            act_state_next = `STL_SS_WALK;
            act_gen_next   = act_gen_reg + 8'd1;
            act_cause      = walk_by_host ? `STL_SEC_WALK : `STL_SEC_STATUS;
            act_walk_start = 1'b1;
        end else if (is_active && drop) begin
            act_state_next = `STL_SS_OUT;
            act_cause      = `STL_SEC_DROP;
            act_walk_abort = (act_state_reg == `STL_SS_WALK);
        end else if (is_active && stall && (act_state_reg == `STL_SS_WALK)) begin
            act_state_next = `STL_SS_OUT;
            act_cause      = `STL_SEC_STALL;
            act_walk_abort = 1'b1;
            act_stalled    = 1'b1;
        end else if (is_active && end_loaded) begin
            act_state_next = `STL_SS_WAIT;
            act_walks      = 1'b1;
        end else if (status_in_sync && (act_state_reg == `STL_SS_WAIT) &&
                     (rec_gen == act_gen_reg)) begin
            act_state_next = `STL_SS_IN_SYNC;
            act_cause      = `STL_SEC_STATUS;
        end

        // Leaving the role ends a running walk
        if (role_change && is_active && (act_state_reg == `STL_SS_WALK)) begin
            act_walk_abort = 1'b1;
        end

        // The new active walks on from the standby's generation
        if (promote) begin
            act_gen_next = sby_gen_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Standby side
    // ------------------------------------------------------------------------
    // The record's own rule comes first. ECC loss and timeout then take the
    // state out whatever the record did, and a role write overrides both.
    wire enter_standby = role_write && (role_new == `STL_ROLE_STANDBY);

    reg  [1:0] sby_state_next;
    reg  [7:0] sby_gen_next;
    reg  [3:0] sby_cause;
    reg        sby_event;
    reg        sby_walks;

    always @(*) begin
        sby_state_next = sby_state_reg;
        sby_gen_next   = sby_gen_reg;
        sby_cause      = `STL_SEC_WALK;
        sby_event      = 1'b0;
        sby_walks      = 1'b0;

        if (good_active) begin
            sby_state_next = gap_state;
            if (kind_start) begin
                sby_state_next = `STL_SS_WALK;
                sby_gen_next   = rec_gen;
                sby_event      = 1'b1;
            end else if (kind_end) begin
                if (end_closes) begin
                    sby_state_next = `STL_SS_IN_SYNC;
                    sby_event      = 1'b1;
                    sby_walks      = 1'b1;
                end
            end else if (((gap_state == `STL_SS_WALK) && (rec_state != `STL_SS_WALK)) ||
                         ((gap_state == `STL_SS_IN_SYNC) &&
                          ((rec_state == `STL_SS_OUT) || (rec_state == `STL_SS_WALK)))) begin
                sby_state_next = `STL_SS_OUT;
                sby_cause      = `STL_SEC_PEER_STATE;
                sby_event      = 1'b1;
            end
        end

        // The refusal's event is the record's own
        if (is_standby && refuse) begin
            sby_state_next = `STL_SS_OUT;
        end
        if (is_standby && timeout_fire && (sby_state_next != `STL_SS_OUT)) begin
            sby_state_next = `STL_SS_OUT;
            sby_cause      = `STL_SEC_TIMEOUT;
            sby_event      = 1'b1;
        end
        if (is_standby && ecc_lost && (sby_state_next != `STL_SS_OUT)) begin
            sby_state_next = `STL_SS_OUT;
            sby_cause      = `STL_SEC_ECC_LOST;
            sby_event      = 1'b1;
        end

        if (enter_standby) begin
            sby_state_next = `STL_SS_OUT;
            sby_cause      = `STL_SEC_ROLE;
        end
    end

    // ------------------------------------------------------------------------
    // Protocol registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            act_state_reg  <= `STL_SS_OUT;
            act_gen_reg    <= 8'd0;
            sby_state_reg  <= `STL_SS_OUT;
            sby_gen_reg    <= 8'd0;
            walk_start_reg <= 1'b0;
            walk_abort_reg <= 1'b0;
        end else begin
            act_state_reg  <= act_state_next;
            act_gen_reg    <= act_gen_next;
            sby_state_reg  <= sby_state_next;
            sby_gen_reg    <= sby_gen_next;
            walk_start_reg <= act_walk_start;
            walk_abort_reg <= act_walk_abort;
        end
    end

    always @(posedge clk) begin
        if (rst || enter_standby) begin
            expect_valid_reg <= 1'b0;
        end else if (good_active) begin
            expect_valid_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            expect_seq_reg   <= 16'd0;
            accepted_seq_reg <= 16'd0;
        end else if (good_active) begin
            expect_seq_reg   <= rec_seq + 16'd1;
            accepted_seq_reg <= rec_seq;
        end
    end

    // Counts the clocks of a silence from one and fires once, against the
    // register as it stands
    always @(posedge clk) begin
        if (rst || !is_standby || enter_standby || good_active) begin
            silence_reg   <= 16'd1;
            timed_out_reg <= 1'b0;
        end else begin
            if (silence_reg != 16'hFFFF) begin
                silence_reg <= silence_reg + 16'd1;
            end
            if (timeout_fire) begin
                timed_out_reg <= 1'b1;
            end
        end
    end

    // After a stall only a transfer on the link lets a STATUS start a walk
    // again, so a stuck link cannot restart walk after walk
    always @(posedge clk) begin
        if (rst || role_wr_valid) begin
            stalled_reg <= 1'b0;
        end else if (act_stalled) begin
            stalled_reg <= 1'b1;
        end else if (sent) begin
            stalled_reg <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Peer refusal
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst || role_write) begin
            refused_reg <= 1'b0;
        end else if (refuse) begin
            refused_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            peer_geom_reg <= 32'd0;
        end else if (refuse) begin
            peer_geom_reg <= rec_geom;
        end
    end

    // ------------------------------------------------------------------------
    // Promotion, drain and restamp
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            promoted_reg    <= 1'b0;
            promo_state_reg <= `STL_SS_OUT;
        end else if (promote) begin
            promoted_reg    <= 1'b1;
            promo_state_reg <= sby_state_reg;
        end
    end

    // The drain waits for the sync op FIFO to empty, then for the last op
    // taken from it to leave the pipeline
    always @(posedge clk) begin
        if (rst || (role_change && !promote)) begin
            draining_reg   <= 1'b0;
            drain_left_reg <= 6'd0;
        end else if (promote) begin
            draining_reg   <= 1'b1;
            drain_left_reg <= DRAIN_CLOCKS[5:0];
        end else if (draining_reg) begin
            if (!sop_empty) begin
                drain_left_reg <= DRAIN_CLOCKS[5:0];
            end else if (drain_left_reg != 6'd0) begin
                drain_left_reg <= drain_left_reg - 6'd1;
            end else begin
                draining_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rst || (role_change && !promote)) begin
            restamp_reg      <= 1'b0;
            restamp_seen_reg <= 1'b0;
        end else if (promote) begin
            restamp_reg      <= 1'b1;
            restamp_seen_reg <= 1'b0;
        end else if (restamp_reg) begin
            if (restamp_running) begin
                restamp_seen_reg <= 1'b1;
            end else if (restamp_seen_reg) begin
                restamp_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Events and counts
    // ------------------------------------------------------------------------
    wire act_moved = is_active && ((act_state_next != act_state_reg) || act_walk_start);
    wire sby_moved = is_standby && sby_event;

    // A role event needs a change of role or the restart of a standby
    wire role_event = role_change || (enter_standby && is_standby);

    wire [1:0] role_after = role_change ? role_new : role;
    wire       sby_after  = (role_after == `STL_ROLE_STANDBY);

    // Seq of an event that no record raised
    wire [15:0] own_seq = sby_after ? accepted_seq_reg : last_sent_seq;

    // First event: the record's discard, or the gap that comes before the
    // record's own effect. A WALK_END refused after a gap goes second.
    wire late_refusal = gap_out && end_refused;

    assign rec_event       = discard || gap_out || end_refused;
    assign rec_event_cause = discard ? discard_cause :
                             gap_out ? `STL_SEC_GAP : `STL_SEC_UNEXPECTED;
    assign rec_event_seq   = (gap_out && !discard) ? expect_seq_reg : rec_seq;
    assign rec_event_state = (gap_out && !discard) ? `STL_SS_OUT : event_state;
    assign rec_event_gen   = (gap_out && !discard) ? sby_gen_reg : event_gen;

    // Second event: role, state change or the late refusal
    wire act_by_status = is_active && (act_cause == `STL_SEC_STATUS);
    wire act_by_end    = is_active && (act_cause == `STL_SEC_WALK) && end_loaded && !act_walk_start;

    assign state_event       = role_event || act_moved || sby_moved || late_refusal;
    assign state_event_cause = role_event   ? `STL_SEC_ROLE :
                               is_active    ? act_cause :
                               late_refusal ? `STL_SEC_UNEXPECTED : sby_cause;
    assign state_event_seq   = role_event                       ? own_seq :
                               act_by_status                    ? rec_seq :
                               act_by_end                       ? next_seq :
                               is_active                        ? last_sent_seq :
                               (good_active && (sby_cause != `STL_SEC_TIMEOUT) &&
                                (sby_cause != `STL_SEC_ECC_LOST)) ? rec_seq : own_seq;
    assign state_event_kind  = role_event                       ? 4'd0 :
                               act_by_status                    ? `STL_SRK_STATUS :
                               act_by_end                       ? `STL_SRK_WALK_END :
                               is_active                        ? 4'd0 :
                               (good_active && (sby_cause != `STL_SEC_TIMEOUT) &&
                                (sby_cause != `STL_SEC_ECC_LOST)) ? rec_kind : 4'd0;

    assign event_role  = role_after;
    assign event_state = (role_after == `STL_ROLE_ACTIVE)  ? act_state_next :
                         (role_after == `STL_ROLE_STANDBY) ? sby_state_next : `STL_SS_OUT;
    assign event_gen   = (role_after == `STL_ROLE_STANDBY) ? sby_gen_next : act_gen_next;

    reg [`STL_SCNT-1:0] pulse;

    always @(*) begin
        pulse = {`STL_SCNT{1'b0}};
        pulse[`STL_SCNT_APPLIED]    = sop_push;
        pulse[`STL_SCNT_BAD_CRC]    = discard && (discard_cause == `STL_SEC_BAD_CRC);
        pulse[`STL_SCNT_BAD_KIND]   = discard && (discard_cause == `STL_SEC_BAD_KIND);
        pulse[`STL_SCNT_BAD_RANGE]  = discard && (discard_cause == `STL_SEC_BAD_RANGE);
        pulse[`STL_SCNT_UNEXPECTED] = (discard && ((discard_cause == `STL_SEC_UNEXPECTED) ||
                                                   (discard_cause == `STL_SEC_REFUSED))) ||
                                      end_refused;
        pulse[`STL_SCNT_GAPS]       = gap;
        pulse[`STL_SCNT_WALKS]      = act_walks || sby_walks;
        pulse[`STL_SCNT_TIMEOUTS]   = timeout_fire;
        pulse[`STL_SCNT_STALLS]     = act_stalled;
    end

    assign count_pulse = pulse;

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign sop_push      = good_active && kind_data;
    assign status_now    = enter_standby || (is_standby && !role_change &&
                                             ((sby_state_next != sby_state_reg) ||
                                              (sby_gen_next != sby_gen_reg)));

    assign active_state  = act_state_reg;
    assign active_gen    = act_gen_reg;
    assign standby_state = sby_state_reg;
    assign standby_gen   = sby_gen_reg;
    assign standby_seq   = accepted_seq_reg;
    assign refused       = refused_reg;
    assign peer_geom     = peer_geom_reg;
    assign promoted      = promoted_reg;
    assign promo_state   = promo_state_reg;
    assign draining      = draining_reg;
    assign stalled       = stalled_reg;

    assign lookup_hold   = is_standby || draining_reg;
    assign scan_mode     = is_standby  ? 2'd1 :
                           restamp_reg ? 2'd2 : 2'd0;
    assign walk_start    = walk_start_reg;
    assign walk_gen      = act_gen_reg;
    assign walk_abort    = walk_abort_reg;

endmodule
