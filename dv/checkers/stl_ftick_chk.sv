// ============================================================================
// stl_ftick_chk.sv : flowlet tick of each operation after period writes
// ============================================================================
`include "stl_defs.vh"

module stl_ftick_chk #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        s_axil_awvalid,
    input  logic                        s_axil_awready,
    input  logic [`STL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                        s_axil_wvalid,
    input  logic                        s_axil_wready,
    input  logic [31:0]                 s_axil_wdata,
    input  logic                        s_axil_bvalid,
    input  logic                        ing_valid,
    input  logic [`STL_CTX_W-1:0]       ing_ctx
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // ------------------------------------------------------------------------
    // Writes seen at the port
    // ------------------------------------------------------------------------
    // The slave holds one address and one data word, and a response rises
    // for every write, so each rise pairs the last address and data taken.
    logic [11:0] write_addr;
    logic [31:0] write_data;
    logic        bvalid_seen;

    always_ff @(posedge clk) begin
        if (rst) begin
            bvalid_seen <= 1'b0;
        end else begin
            bvalid_seen <= s_axil_bvalid;
            if (s_axil_awvalid && s_axil_awready) begin
                write_addr <= {s_axil_awaddr[11:2], 2'b00};
            end
            if (s_axil_wvalid && s_axil_wready) begin
                write_data <= s_axil_wdata;
            end
        end
    end

    // A response seen high at this edge for the first time rose at the last one
    wire period_written = (HAS_FTAB != 0) && s_axil_bvalid && !bvalid_seen &&
                          write_addr == `STL_REG_FLOWLET_TICK_PERIOD;

    // ------------------------------------------------------------------------
    // Reference flowlet tick
    // ------------------------------------------------------------------------
    // Each edge works out the tick that an operation accepted at the last
    // edge carries, F + floor((n - w) / P) modulo 65536 after a write of P
    // whose response rose at edge w. The edge of the write itself keeps the
    // count of the period before it.
    logic [`STL_FTICK_W-1:0] carry;
    logic [31:0]             phase;
    logic [31:0]             period;
    logic [`STL_FTICK_W-1:0] carry_last;
    logic [`STL_FTICK_W-1:0] carry_before;

    always_ff @(posedge clk) begin
        logic [`STL_FTICK_W-1:0] carry_now;
        logic [31:0]             phase_now;

        if (rst) begin
            carry        <= '0;
            phase        <= '0;
            period       <= '0;
            carry_last   <= '0;
            carry_before <= '0;
        end else begin
            carry_now = carry;
            phase_now = phase;
            if (period != 0) begin
                if (phase + 1 == period) begin
                    carry_now = carry + 1'b1;
                    phase_now = 0;
                end else begin
                    phase_now = phase + 1;
                end
            end
            if (period_written) begin
                phase_now = 0;
                period    <= write_data;
            end
            carry        <= carry_now;
            phase        <= phase_now;
            carry_last   <= carry_now;
            carry_before <= carry_last;
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    // An operation accepted at edge n leaves the ingress in the clock after
    // edge n + 2, when carry_before holds the tick of edge n.
    ftick_of_acceptance: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ing_valid |-> ing_ctx[`STL_CTX_FTICK] == carry_before);

    ftick_moving: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ing_valid && ing_ctx[`STL_CTX_FTICK] != '0 && period != 0);

    period_of_one: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        period_written && write_data == 32'd1);

endmodule
