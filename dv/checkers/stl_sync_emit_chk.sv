// ============================================================================
// stl_sync_emit_chk.sv : sequence numbers of the sync records sent
// ============================================================================
`include "stl_defs.vh"

module stl_sync_emit_chk (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   skip,
    input  logic                   active_load,
    input  logic                   m_sync_tvalid,
    input  logic                   m_sync_tready,
    input  logic [`STL_SYNC_W-1:0] m_sync_tdata
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // ------------------------------------------------------------------------
    // Drops between records
    // ------------------------------------------------------------------------
    // A drop in the clock of a load counts for the record after it
    logic        drop_since_reg;
    logic        out_skip_reg;
    logic        have_previous;
    logic [15:0] previous_seq;

    wire transfer    = m_sync_tvalid && m_sync_tready;
    wire from_active = m_sync_tdata[`STL_SR_KIND] != `STL_SRK_STATUS;

    always_ff @(posedge clk) begin
        if (rst) begin
            drop_since_reg <= 1'b0;
            out_skip_reg   <= 1'b0;
            have_previous  <= 1'b0;
            previous_seq   <= '0;
        end else begin
            if (active_load) begin
                out_skip_reg   <= drop_since_reg;
                drop_since_reg <= skip;
            end else if (skip) begin
                drop_since_reg <= 1'b1;
            end
            if (transfer && from_active) begin
                have_previous <= 1'b1;
                previous_seq  <= m_sync_tdata[`STL_SR_SEQ];
            end
        end
    end

    seq_one_up: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        transfer && from_active && have_previous && !out_skip_reg |->
            m_sync_tdata[`STL_SR_SEQ] == 16'(previous_seq + 1));

    seq_skips_one_after_drop: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        transfer && from_active && have_previous && out_skip_reg |->
            m_sync_tdata[`STL_SR_SEQ] == 16'(previous_seq + 2));

endmodule
