// ============================================================================
// stl_chk_reset_seen.sv : flag raised by the first reset
// ============================================================================

// Checks wait for the first reset, because a random start can show a clock
// edge at time 0 before the testbench drives rst.
module stl_chk_reset_seen (
    input  logic clk,
    input  logic rst,
    output logic seen
);

    logic seen_reg = 1'b0;

    always @(posedge clk) begin
        if (rst) begin
            seen_reg <= 1'b1;
        end
    end

    assign seen = seen_reg;

endmodule
