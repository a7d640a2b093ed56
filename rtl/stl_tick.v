// ============================================================================
// stl_tick.v : programmable tick counter with restart
// ============================================================================
`include "stl_defs.vh"

module stl_tick #(
    parameter TICK_W = 16
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [31:0]       period,
    input  wire              restart,
    output wire [TICK_W-1:0] tick
);

    // A restart counts its own clock as the first of the new period, and a
    // period of zero stops the tick
    reg              on_reg;
    reg [31:0]       last_reg;
    reg [31:0]       count_reg;
    reg [TICK_W-1:0] tick_reg;

    wire step_now = (period == 32'd1);

    always @(posedge clk) begin
        if (rst) begin
            on_reg    <= 1'b0;
            last_reg  <= 32'd0;
            count_reg <= 32'd0;
            tick_reg  <= {TICK_W{1'b0}};
        end else begin
            on_reg   <= (period != 32'd0);
            last_reg <= period - 32'd1;
            if (restart) begin
                count_reg <= step_now ? 32'd0 : 32'd1;
                if (step_now) begin
                    tick_reg <= tick_reg + 1'b1;
                end
            end else if (on_reg) begin
                if (count_reg >= last_reg) begin
                    count_reg <= 32'd0;
                    tick_reg  <= tick_reg + 1'b1;
                end else begin
                    count_reg <= count_reg + 32'd1;
                end
            end
        end
    end

    assign tick = tick_reg;

endmodule
