// ============================================================================
// stl_chk_walk_span.sv : walk op spacings in force after WALK_INTVL writes
// ============================================================================

// The port changes at the edge at which the write response rises. For the
// three edges after it either the old or the new spacing may apply, so both
// bounds are given, and from the fourth edge on only the new one. A change
// within the window of another widens the window's bounds until four edges
// after the last change.
module stl_chk_walk_span #(
    parameter int SPACING = 9,
    parameter int SETTLE  = 4
) (
    input  logic        clk,
    input  logic        rst,
    input  logic [15:0] walk_intvl,
    output logic [15:0] span_low,
    output logic [15:0] span_high
);

    logic [15:0] intvl_seen;
    logic [15:0] low_reg;
    logic [15:0] high_reg;
    int unsigned age_reg;

    function automatic logic [15:0] span_of(input logic [15:0] value);
        return (value > 16'(SPACING)) ? value : 16'(SPACING);
    endfunction

    // Window of the changes so far
    wire         fresh       = walk_intvl != intvl_seen;
    wire         open        = age_reg < SETTLE;
    wire  [15:0] span_now    = span_of(walk_intvl);
    wire  [15:0] low_before  = open ? low_reg  : span_of(intvl_seen);
    wire  [15:0] high_before = open ? high_reg : span_of(intvl_seen);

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

    always_ff @(posedge clk) begin
        intvl_seen <= walk_intvl;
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
