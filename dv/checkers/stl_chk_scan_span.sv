// ============================================================================
// stl_chk_scan_span.sv : scan op spacings in force after SCAN_INTVL writes
// ============================================================================

// The port changes at the edge at which the write response rises. For the
// three edges after it either the old or the new spacing may apply, and from
// the fourth edge on only the new one, as in stl_chk_walk_span. A value of
// zero issues no op, so span_low is the least spacing of the nonzero values
// that may apply, and stopped is set while only zero may apply.
module stl_chk_scan_span #(
    parameter int SPACING = 9,
    parameter int SETTLE  = 4
) (
    input  logic        clk,
    input  logic        rst,
    input  logic [15:0] scan_interval,
    output logic [16:0] span_low,
    output logic        stopped
);

    localparam logic [16:0] STOPPED = 17'h10000;

    logic [15:0] intvl_seen;
    logic [16:0] low_reg;
    int unsigned age_reg;

    function automatic logic [16:0] span_of(input logic [15:0] value);
        if (value == 16'd0) begin
            return STOPPED;
        end
        return (value > 16'(SPACING)) ? {1'b0, value} : 17'(SPACING);
    endfunction

    wire         fresh      = scan_interval != intvl_seen;
    wire         open       = age_reg < SETTLE;
    wire  [16:0] span_now   = span_of(scan_interval);
    wire  [16:0] low_before = open ? low_reg : span_of(intvl_seen);

    always_comb begin
        if (fresh) begin
            span_low = (low_before < span_now) ? low_before : span_now;
        end else if (open) begin
            span_low = low_reg;
        end else begin
            span_low = span_now;
        end
    end

    assign stopped = span_low == STOPPED;

    always_ff @(posedge clk) begin
        intvl_seen <= scan_interval;
        low_reg    <= span_low;
        if (rst) begin
            age_reg <= SETTLE;
        end else if (fresh) begin
            age_reg <= 2;
        end else if (open) begin
            age_reg <= age_reg + 1;
        end
    end

endmodule
