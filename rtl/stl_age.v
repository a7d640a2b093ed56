// ============================================================================
// stl_age.v : aging and flowlet ticks, idle scanner
// ============================================================================
`include "stl_defs.vh"

module stl_age #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      init_done,

    input  wire [31:0]               tick_period,
    input  wire [31:0]               flowlet_period,
    input  wire                      flowlet_restart,
    input  wire [15:0]               scan_interval,
    input  wire [15:0]               walk_intvl,

    input  wire                      walk_start,
    input  wire [7:0]                walk_gen,
    input  wire                      walk_abort,
    input  wire                      walk_room,
    input  wire                      walk_slot_room,
    input  wire [1:0]                scan_mode,
    output wire                      walk_running,
    output wire                      restamp_running,

    output wire                      scan_req_valid,
    output wire [BKT_W-1:0]          scan_req_index,
    output wire [`STL_SCAN_FLAGS_W-1:0] scan_req_flags,
    output wire                      scan_block,
    output wire                      slot_block,
    input  wire                      scan_grant,

    output wire [`STL_TICK_W-1:0]    tick,
    output wire [`STL_FTICK_W-1:0]   ftick,
    output wire [31:0]               scan_passes
);

    localparam PASS_DELAY = `STL_LAT_DEFAULT;
    localparam SPACING    = `STL_SCAN_SPACING;

    // ------------------------------------------------------------------------
    // Tick
    // ------------------------------------------------------------------------
    // The period is registered less one so the wrap test is a plain compare.
    // A period lowered below the running count ends the current tick at once.
    reg                   period_on_reg;
    reg [31:0]            period_last_reg;
    reg [31:0]            period_count_reg;
    reg [`STL_TICK_W-1:0] tick_reg;

    always @(posedge clk) begin
        if (rst) begin
            period_on_reg    <= 1'b0;
            period_last_reg  <= 32'd0;
            period_count_reg <= 32'd0;
            tick_reg         <= {`STL_TICK_W{1'b0}};
        end else begin
            period_on_reg   <= (tick_period != 32'd0);
            period_last_reg <= tick_period - 32'd1;
            if (period_on_reg) begin
                if (period_count_reg >= period_last_reg) begin
                    period_count_reg <= 32'd0;
                    tick_reg         <= tick_reg + 1'b1;
                end else begin
                    period_count_reg <= period_count_reg + 32'd1;
                end
            end
        end
    end

    assign tick = tick_reg;

    // ------------------------------------------------------------------------
    // Flowlet tick
    // ------------------------------------------------------------------------
    // The restart strobe arrives one clock after the write response rises,
    // so this count runs one clock behind the flowlet tick of acceptance and
    // the ingress samples it one clock after acceptance.
    stl_tick #(
        .TICK_W (`STL_FTICK_W)
    ) u_flowlet_tick (
        .clk     (clk),
        .rst     (rst),
        .period  (flowlet_period),
        .restart (flowlet_restart),
        .tick    (ftick)
    );

    // ------------------------------------------------------------------------
    // Walks and the restamp pass
    // ------------------------------------------------------------------------
    // A walk covers the next 2^BKT_W scan ops from wherever the index stands.
    // A start while a walk runs begins the new walk at the next op, and a
    // start in the clock of an abort wins.
    localparam [BKT_W:0] PASS_OPS = {1'b1, {BKT_W{1'b0}}};

    reg             walk_on_reg;
    reg [BKT_W:0]   walk_count_reg;
    reg [7:0]       walk_gen_reg;
    reg [1:0]       mode_reg;
    reg             restamp_seen_reg;
    reg             restamp_on_reg;
    reg [BKT_W:0]   restamp_count_reg;
    reg [15:0]      walk_threshold_reg;

    wire walk_last    = walk_on_reg && (walk_count_reg == PASS_OPS - 1'b1);
    wire restamp_last = restamp_on_reg && (restamp_count_reg == PASS_OPS - 1'b1);
    wire restamp_req  = (scan_mode == `STL_SCAN_MODE_RESTAMP) && !restamp_seen_reg;

    always @(posedge clk) begin
        if (rst) begin
            walk_on_reg        <= 1'b0;
            walk_count_reg     <= {(BKT_W+1){1'b0}};
            walk_gen_reg       <= 8'd0;
            mode_reg           <= `STL_SCAN_MODE_NORMAL;
            restamp_seen_reg   <= 1'b0;
            restamp_on_reg     <= 1'b0;
            restamp_count_reg  <= {(BKT_W+1){1'b0}};
            walk_threshold_reg <= SPACING - 16'd2;
        end else begin
            mode_reg           <= scan_mode;
            walk_threshold_reg <= (walk_intvl > SPACING) ? walk_intvl - 16'd2 : SPACING - 16'd2;

            if (walk_start && init_done) begin
                walk_on_reg    <= 1'b1;
                walk_count_reg <= {(BKT_W+1){1'b0}};
                walk_gen_reg   <= walk_gen;
            end else if (walk_abort) begin
                walk_on_reg <= 1'b0;
            end else if (scan_grant && walk_on_reg) begin
                walk_count_reg <= walk_count_reg + 1'b1;
                if (walk_last) begin
                    walk_on_reg <= 1'b0;
                end
            end

            restamp_seen_reg <= (scan_mode == `STL_SCAN_MODE_RESTAMP);
            if (scan_mode != `STL_SCAN_MODE_RESTAMP) begin
                restamp_on_reg <= 1'b0;
            end else if (restamp_req) begin
                restamp_on_reg    <= 1'b1;
                restamp_count_reg <= {(BKT_W+1){1'b0}};
            end else if (scan_grant && restamp_on_reg) begin
                restamp_count_reg <= restamp_count_reg + 1'b1;
                if (restamp_last) begin
                    restamp_on_reg <= 1'b0;
                end
            end
        end
    end

    assign walk_running = walk_on_reg;

    // Flags of the op granted next
    wire no_purge = (mode_reg == `STL_SCAN_MODE_STANDBY) && !restamp_on_reg;
    wire no_age   = no_purge || restamp_on_reg ||
                    (walk_on_reg && (scan_interval == 16'd0));

    assign scan_req_flags = {restamp_on_reg,
                             no_purge,
                             no_age,
                             walk_gen_reg,
                             walk_last,
                             walk_on_reg && (walk_count_reg == {(BKT_W+1){1'b0}}),
                             walk_on_reg};

    // Walk ops leave only while the queue has room for their records, and
    // a forced slot, decided a clock ahead, needs one place more
    assign scan_block = walk_on_reg && !walk_room;
    assign slot_block = walk_on_reg && !walk_slot_room;

    // ------------------------------------------------------------------------
    // Scan requests
    // ------------------------------------------------------------------------
    // A request made at one edge is granted at the next at the earliest, so
    // it is raised two clocks short of the interval. since_grant_reg counts
    // the clocks after the last grant and saturates.
    //
    // An interval below nine acts as nine. A scan op sends its live count
    // decrements one a clock, up to nine, and they must end before the next
    // scan op sends its own. A walk runs even with the interval at zero, so
    // that it ends, and its own spacing replaces SCAN_INTVL. The restamp pass
    // has no request of its own and rides on the ops that are issued anyway.
    reg             interval_on_reg;
    reg [15:0]      threshold_reg;
    reg [15:0]      since_grant_reg;
    reg             request_reg;
    reg             request_walk_reg;
    reg [BKT_W-1:0] index_reg;

    wire scan_due    = interval_on_reg && !walk_on_reg && (since_grant_reg >= threshold_reg);
    wire walk_due    = walk_on_reg && (since_grant_reg >= walk_threshold_reg);

    wire request_next = !scan_grant && (scan_due || walk_due);

    always @(posedge clk) begin
        if (rst) begin
            interval_on_reg  <= 1'b0;
            threshold_reg    <= SPACING - 16'd2;
            since_grant_reg  <= 16'd0;
            request_reg      <= 1'b0;
            request_walk_reg <= 1'b0;
            index_reg        <= {BKT_W{1'b0}};
        end else begin
            interval_on_reg <= (scan_interval != 16'd0);
            threshold_reg   <= (scan_interval > SPACING) ? scan_interval - 16'd2 : SPACING - 16'd2;

            if (scan_grant) begin
                since_grant_reg <= 16'd0;
                index_reg       <= index_reg + 1'b1;
            end else if (since_grant_reg != 16'hFFFF) begin
                since_grant_reg <= since_grant_reg + 16'd1;
            end

            request_reg      <= init_done && request_next;
            request_walk_reg <= walk_on_reg;
        end
    end

    // A request raised for a walk that has ended since is dropped, so an
    // abandoned walk leaves no op behind at the scan pacing
    assign scan_req_valid = request_reg && !scan_block && !(request_walk_reg && !walk_on_reg);
    assign scan_req_index = index_reg;

    // ------------------------------------------------------------------------
    // Completed passes
    // ------------------------------------------------------------------------
    // A pass counts once its last op has run the whole pipeline. The delay
    // line holds one bit per clock, so passes closer together than the
    // pipeline depth still count.
    reg [PASS_DELAY-1:0] pass_delay_reg;
    reg [PASS_DELAY-1:0] restamp_delay_reg;
    reg [31:0]           passes_reg;

    always @(posedge clk) begin
        if (rst) begin
            pass_delay_reg    <= {PASS_DELAY{1'b0}};
            restamp_delay_reg <= {PASS_DELAY{1'b0}};
            passes_reg        <= 32'd0;
        end else begin
            pass_delay_reg    <= {pass_delay_reg[PASS_DELAY-2:0], scan_grant && (&index_reg)};
            restamp_delay_reg <= {restamp_delay_reg[PASS_DELAY-2:0], scan_grant && restamp_last};
            if (pass_delay_reg[PASS_DELAY-1]) begin
                passes_reg <= passes_reg + 32'd1;
            end
        end
    end

    assign scan_passes = passes_reg;

    // The restamp pass ends once its last op has been decided
    assign restamp_running = restamp_req || restamp_on_reg || (|restamp_delay_reg);

endmodule
