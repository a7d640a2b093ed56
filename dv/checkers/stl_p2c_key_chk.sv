// ============================================================================
// stl_p2c_key_chk.sv : exact key of one sampler bank
// ============================================================================
`include "stl_defs.vh"

module stl_p2c_key_chk (
    input  logic                    clk,
    input  logic [5:3]              run,
    input  logic [`STL_LOAD_W-1:0]  load4,
    input  logic [`STL_LOAD_W-1:0]  ecn4,
    input  logic [`STL_PEND_W-1:0]  pend4,
    input  logic [3:0]              gain,
    input  logic [3:0]              pend_shift,
    input  logic [`STL_LOAD_W-1:0]  key_sat
);

    // Each term as the specification writes it, with the ECN term clamped
    // before the sum
    function automatic logic [`STL_LOAD_W-1:0] reference_key(
        input logic [`STL_LOAD_W-1:0] load,
        input logic [`STL_LOAD_W-1:0] ecn,
        input logic [`STL_PEND_W-1:0] pend,
        input logic [3:0]             ecn_gain,
        input logic [3:0]             shift
    );
        longint ecn_term;
        longint sum;

        ecn_term = (longint'(ecn) << ecn_gain) >> 8;
        if (ecn_term > 65535) begin
            ecn_term = 65535;
        end
        sum = longint'(load) + ecn_term + (longint'(pend) << shift);
        return (sum > 65535) ? 16'hFFFF : sum[15:0];
    endfunction

    logic [`STL_LOAD_W-1:0] expected;
    logic                   ecn_clamped;
    logic                   sum_saturated;

    always_comb begin
        expected      = reference_key(load4, ecn4, pend4, gain, pend_shift);
        ecn_clamped   = ((longint'(ecn4) << gain) >> 8) > 65535;
        sum_saturated = longint'(load4) + ((longint'(ecn4) << gain) >> 8) +
                        (longint'(pend4) << pend_shift) > 65535;
    end

    key_exact: assert property (@(posedge clk) disable iff ($isunknown(run))
        run[4] |-> key_sat == expected);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    ecn_term_used: cover property (@(posedge clk) disable iff ($isunknown(run))
        run[4] && ecn4 != '0 && !sum_saturated);

    ecn_term_clamped: cover property (@(posedge clk) disable iff ($isunknown(run))
        run[4] && ecn_clamped);

    three_terms_saturate: cover property (@(posedge clk) disable iff ($isunknown(run))
        run[4] && !ecn_clamped && sum_saturated && load4 != '0 && ecn4 != '0 && pend4 != '0);

endmodule
