// ============================================================================
// stl_sync_emit.v : sync record emitter with sequence and CRC
// ============================================================================
`include "stl_defs.vh"

module stl_sync_emit #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  wire                     clk,
    input  wire                     rst,

    input  wire [1:0]               role,
    input  wire [31:0]              geom,
    input  wire [15:0]              sync_hb,
    input  wire [15:0]              sync_status_period,

    input  wire [1:0]               active_state,
    input  wire [7:0]               active_gen,
    input  wire                     skip,

    input  wire [1:0]               standby_state,
    input  wire [7:0]               standby_gen,
    input  wire [15:0]              standby_seq,
    input  wire                     status_now,

    input  wire                     head_valid,
    output wire                     head_pop,
    input  wire [1:0]               head_item,
    input  wire [3:0]               head_lane,
    input  wire [7:0]               head_gen,
    input  wire [BKT_W-1:0]         head_index,
    input  wire [`STL_SF_W-1:0]     head_state,

    output wire                     m_sync_tvalid,
    input  wire                     m_sync_tready,
    output wire [`STL_SYNC_W-1:0]   m_sync_tdata,

    output wire                     start_loaded,
    output wire                     end_loaded,
    output wire                     sent,
    output wire [15:0]              next_seq,
    output wire [15:0]              last_sent_seq
);

    localparam [1:0] ITEM_DATA  = 2'd0;
    localparam [1:0] ITEM_START = 2'd1;
    localparam [1:0] ITEM_END   = 2'd2;

    wire is_active  = (role == `STL_ROLE_ACTIVE);
    wire is_standby = (role == `STL_ROLE_STANDBY);

    // ------------------------------------------------------------------------
    // Output register
    // ------------------------------------------------------------------------
    reg                    out_valid_reg;
    reg [`STL_SYNC_W-1:0]  out_data_reg;
    reg                    out_status_reg;

    wire out_free = !out_valid_reg || m_sync_tready;
    wire transfer = out_valid_reg && m_sync_tready;

    // ------------------------------------------------------------------------
    // Heartbeat and STATUS timers
    // ------------------------------------------------------------------------
    // Both count down from the register value and fire at one, so a record
    // follows after exactly that many clocks. A timer reloads on every record
    // loaded, which makes the heartbeat count only clocks with the link idle.
    reg  [15:0] hb_left_reg;
    reg  [15:0] status_left_reg;
    reg         status_pending_reg;

    wire hb_due     = (sync_hb != 16'd0) && (hb_left_reg <= 16'd1) && !out_valid_reg;
    wire status_due = status_pending_reg ||
                      ((sync_status_period != 16'd0) && (status_left_reg <= 16'd1));

    // ------------------------------------------------------------------------
    // Load choice
    // ------------------------------------------------------------------------
    wire head_marker  = (head_item != ITEM_DATA);
    wire head_current = (active_state == `STL_SS_WALK) && (head_gen == active_gen);
    wire head_take    = is_active && head_valid && out_free;

    // A marker of a walk that is no longer running is popped unsent
    wire load_head    = head_take && (!head_marker || head_current);
    wire load_hb      = is_active && !head_valid && out_free && hb_due;
    wire load_status  = is_standby && out_free && status_due;
    wire load         = load_head || load_hb || load_status;

    assign head_pop     = head_take;
    assign start_loaded = load_head && (head_item == ITEM_START);
    assign end_loaded   = load_head && (head_item == ITEM_END);

    // ------------------------------------------------------------------------
    // Sequence numbers
    // ------------------------------------------------------------------------
    reg        skip_reg;
    reg [15:0] seq_next_reg;
    reg [15:0] last_sent_reg;

    wire        active_load = load_head || load_hb;
    wire [15:0] seq_now     = seq_next_reg + {15'd0, skip_reg};

    always @(posedge clk) begin
        if (rst) begin
            skip_reg     <= 1'b0;
            seq_next_reg <= 16'd0;
        end else begin
            if (active_load) begin
                seq_next_reg <= seq_now + 16'd1;
            end
            if (skip) begin
                skip_reg <= 1'b1;
            end else if (active_load) begin
                skip_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            last_sent_reg <= 16'd0;
        end else if (transfer && !out_status_reg) begin
            last_sent_reg <= out_data_reg[`STL_SR_SEQ];
        end
    end

    assign next_seq      = seq_now;
    assign last_sent_seq = last_sent_reg;

    // ------------------------------------------------------------------------
    // Record body
    // ------------------------------------------------------------------------
    wire        lane_stash = (head_lane == 4'd8);
    wire        entry_on   = head_state[`STL_SF_VALID];
    wire [12:0] loc_index  = {{(13 - BKT_W){1'b0}}, head_index};

    reg [`STL_SR_BODY_W-1:0] body;

    always @(*) begin
        body = {`STL_SR_BODY_W{1'b0}};
        if (load_status) begin
            body[`STL_SR_KIND]  = `STL_SRK_STATUS;
            body[`STL_SR_STATE] = standby_state;
            body[`STL_SR_SEQ]   = standby_seq;
            body[`STL_SR_GEN]   = standby_gen;
            body[`STL_SR_GEOM]  = geom;
        end else begin
            body[`STL_SR_STATE] = active_state;
            body[`STL_SR_SEQ]   = seq_now;
            body[`STL_SR_GEN]   = active_gen;
            if (load_hb) begin
                body[`STL_SR_KIND] = `STL_SRK_HEARTBEAT;
                body[`STL_SR_GEOM] = geom;
            end else if (head_item == ITEM_START) begin
                body[`STL_SR_KIND] = `STL_SRK_WALK_START;
                body[`STL_SR_GEN]  = head_gen;
                body[`STL_SR_GEOM] = geom;
            end else if (head_item == ITEM_END) begin
                body[`STL_SR_KIND] = `STL_SRK_WALK_END;
                body[`STL_SR_GEN]  = head_gen;
                body[`STL_SR_GEOM] = geom;
            end else begin
                body[`STL_SR_KIND]      = `STL_SRK_DATA;
                body[`STL_SR_LOC_STASH] = lane_stash;
                body[`STL_SR_LOC_SUB]   = !lane_stash && head_lane[2];
                body[`STL_SR_LOC_WAY]   = lane_stash ? 2'd0 : head_lane[1:0];
                body[`STL_SR_LOC_INDEX] = loc_index;
                body[`STL_SR_VALID]     = entry_on;
                body[`STL_SR_CLOSING]   = entry_on && head_state[`STL_SF_CLOSING];
                body[`STL_SR_MEMBER]    = head_state[`STL_SF_MEMBER] & {12{entry_on}};
                body[`STL_SR_FP]        = head_state[`STL_SF_FP] & {64{entry_on}};
            end
        end
    end

    wire [15:0] crc;

    stl_sync_crc u_crc (
        .body (body),
        .crc  (crc)
    );

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            out_valid_reg <= 1'b0;
        end else if (load) begin
            out_valid_reg <= 1'b1;
        end else if (transfer) begin
            out_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load) begin
            out_data_reg   <= {crc, body};
            out_status_reg <= load_status;
        end
    end

    always @(posedge clk) begin
        if (rst || !is_active || load) begin
            hb_left_reg <= sync_hb;
        end else if (!out_valid_reg && (hb_left_reg != 16'd0)) begin
            hb_left_reg <= hb_left_reg - 16'd1;
        end
    end

    always @(posedge clk) begin
        if (rst || !is_standby || load_status) begin
            status_left_reg <= sync_status_period;
        end else if (status_left_reg != 16'd0) begin
            status_left_reg <= status_left_reg - 16'd1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            status_pending_reg <= 1'b0;
        end else if (status_now) begin
            status_pending_reg <= 1'b1;
        end else if (load_status || !is_standby) begin
            status_pending_reg <= 1'b0;
        end
    end

    assign m_sync_tvalid = out_valid_reg && !rst;
    assign m_sync_tdata  = out_data_reg;
    assign sent          = transfer;

endmodule
