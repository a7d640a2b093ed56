// ============================================================================
// stl_sync_emit.v : sync record emitter with sequence and CRC
// ============================================================================
`include "stl_defs.vh"

module stl_sync_emit (
    input  wire                     clk,
    input  wire                     rst,

    input  wire [1:0]               role,
    input  wire                     leaving,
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
    input  wire [7:0]               head_gen,
    input  wire [95:0]              head_fields,
    input  wire [15:0]              head_crc,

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
    // Both count up from one and are compared with the register as it
    // stands, so a write in mid-silence takes effect at once. The heartbeat
    // timer restarts on every record loaded and counts only clocks with the
    // link idle. Both stop at the top.
    reg  [15:0] hb_count_reg;
    reg  [15:0] status_count_reg;
    reg         status_pending_reg;

    wire hb_due     = (sync_hb != 16'd0) && (hb_count_reg >= sync_hb) && !out_valid_reg;
    wire status_due = status_pending_reg ||
                      ((sync_status_period != 16'd0) && (status_count_reg >= sync_status_period));

    // ------------------------------------------------------------------------
    // Load choice
    // ------------------------------------------------------------------------
    wire head_marker  = (head_item != ITEM_DATA);
    wire head_current = (active_state == `STL_SS_WALK) && (head_gen == active_gen);

    // The role changes an edge after the write response rises, and from that
    // response edge on only the record already offered may leave. A block
    // leaving ACTIVE therefore loads nothing in its last active clock, and
    // the head stays in the queue to be counted with the discard.
    wire sending      = is_active && !leaving;
    wire head_take    = sending && head_valid && out_free;

    // A marker of a walk that is no longer running is popped unsent
    wire load_head    = head_take && (!head_marker || head_current);
    wire load_hb      = sending && !head_valid && out_free && hb_due;
    wire load_status  = is_standby && out_free && status_due;
    wire load         = load_head || load_hb || load_status;

    assign head_pop     = head_take;
    assign start_loaded = load_head && (head_item == ITEM_START);
    assign end_loaded   = load_head && (head_item == ITEM_END);

    // ------------------------------------------------------------------------
    // Sequence numbers
    // ------------------------------------------------------------------------
    // The number after the next is kept too, so a skip costs no adder in
    // front of the CRC network
    reg        skip_reg;
    reg [15:0] seq_next_reg;
    reg [15:0] seq_after_reg;
    reg [15:0] last_sent_reg;

    wire        active_load = load_head || load_hb;
    wire [15:0] seq_now     = skip_reg ? seq_after_reg : seq_next_reg;

    always @(posedge clk) begin
        if (rst) begin
            skip_reg      <= 1'b0;
            seq_next_reg  <= 16'd1;
            seq_after_reg <= 16'd2;
        end else begin
            if (active_load) begin
                seq_next_reg  <= seq_now + 16'd1;
                seq_after_reg <= seq_now + 16'd2;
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
    // Record body and CRC
    // ------------------------------------------------------------------------
    // The body follows the role and the queue head alone, so the link's
    // ready and the timer compares reach only the load enable. The CRC is
    // the share of the header bits, formed here, and the share of bits
    // 127:32, which comes with the queue head or is the constant of the
    // geometry word.
    wire pick_status = !is_active;
    wire pick_hb     = !head_valid;
    wire pick_data   = !pick_status && !pick_hb && (head_item == ITEM_DATA);

    reg [31:0] header;

    always @(*) begin
        header = 32'd0;
        if (pick_status) begin
            header[`STL_SR_KIND]  = `STL_SRK_STATUS;
            header[`STL_SR_STATE] = standby_state;
            header[`STL_SR_SEQ]   = standby_seq;
            header[`STL_SR_GEN]   = standby_gen;
        end else begin
            header[`STL_SR_STATE] = active_state;
            header[`STL_SR_SEQ]   = seq_now;
            header[`STL_SR_GEN]   = active_gen;
            if (pick_hb) begin
                header[`STL_SR_KIND] = `STL_SRK_HEARTBEAT;
            end else if (head_item == ITEM_START) begin
                header[`STL_SR_KIND] = `STL_SRK_WALK_START;
                header[`STL_SR_GEN]  = head_gen;
            end else if (head_item == ITEM_END) begin
                header[`STL_SR_KIND] = `STL_SRK_WALK_END;
                header[`STL_SR_GEN]  = head_gen;
            end else begin
                header[`STL_SR_KIND] = `STL_SRK_DATA;
            end
        end
    end

    wire [15:0] header_crc;
    wire [15:0] geom_crc;

    stl_sync_crc u_header_crc (
        .body ({{(`STL_SR_BODY_W - 32){1'b0}}, header}),
        .crc  (header_crc)
    );

    stl_sync_crc #(
        .WITH_INIT (0)
    ) u_geom_crc (
        .body      ({{(`STL_SR_BODY_W - 64){1'b0}}, geom, 32'd0}),
        .crc       (geom_crc)
    );

    wire [95:0]                 upper = pick_data ? head_fields : {64'd0, geom};
    wire [15:0]                 crc   = header_crc ^ (pick_data ? head_crc : geom_crc);
    wire [`STL_SR_BODY_W-1:0]   body  = {48'd0, upper, header};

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
            hb_count_reg <= 16'd1;
        end else if (!out_valid_reg && (hb_count_reg != 16'hFFFF)) begin
            hb_count_reg <= hb_count_reg + 16'd1;
        end
    end

    always @(posedge clk) begin
        if (rst || !is_standby || load_status) begin
            status_count_reg <= 16'd1;
        end else if (status_count_reg != 16'hFFFF) begin
            status_count_reg <= status_count_reg + 16'd1;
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
