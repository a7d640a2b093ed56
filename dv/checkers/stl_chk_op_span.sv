// ============================================================================
// stl_chk_op_span.sv : scan and walk op spacings in force after interval writes
// ============================================================================

// The port changes at the edge at which the write response rises. For the
// three edges after it either the old or the new spacing may apply, so both
// bounds are given, and from the fourth edge on only the new one. A change
// within the window of another widens the window's bounds until four edges
// after the last change. With ZERO_STOPS an interval of zero issues no op, so
// its spacing reads as STOPPED, span_low is the least spacing of the nonzero
// values that may apply, and stopped is set while only zero may apply.
module stl_chk_op_span #(
    parameter int SPACING    = 9,
    parameter int SETTLE     = 4,
    parameter bit ZERO_STOPS = 1'b0
) (
    input  logic        clk,
    input  logic        rst,
    input  logic [15:0] interval,
    output logic [16:0] span_low,
    output logic [16:0] span_high,
    output logic        stopped
);

    localparam logic [16:0] STOPPED = 17'h10000;

    logic [15:0] intvl_seen;
    logic [16:0] low_reg;
    logic [16:0] high_reg;
    int unsigned age_reg;

    function automatic logic [16:0] span_of(input logic [15:0] value);
        if (ZERO_STOPS && value == 16'd0) begin
            return STOPPED;
        end
        return (value > 16'(SPACING)) ? {1'b0, value} : 17'(SPACING);
    endfunction

    // Window of the changes so far
    wire         fresh       = interval != intvl_seen;
    wire         open        = age_reg < SETTLE;
    wire  [16:0] span_now    = span_of(interval);
    wire  [16:0] low_before  = open ? low_reg  : span_of(intvl_seen);
    wire  [16:0] high_before = open ? high_reg : span_of(intvl_seen);

    always_comb begin
        if (fresh) begin
            span_low  = (low_before < span_now) ? low_before : span_now;
            span_high = (high_before > span_now) ? high_before : span_now;
        end else if (open) begin
            span_low  = low_reg;
            span_high = high_reg;
        end else begin
            span_low  = span_now;
            span_high = span_now;
        end
    end

    assign stopped = span_low == STOPPED;

    always_ff @(posedge clk) begin
        intvl_seen <= interval;
        low_reg    <= span_low;
        high_reg   <= span_high;
        if (rst) begin
            age_reg <= SETTLE;
        end else if (fresh) begin
            age_reg <= 2;
        end else if (open) begin
            age_reg <= age_reg + 1;
        end
    end

endmodule
