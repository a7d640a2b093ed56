// ============================================================================
// stl_ftab_chk.sv : assertions of the flow table
// ============================================================================
`include "stl_defs.vh"

module stl_ftab_chk #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      ftab_init_done,
    input  logic                                      in_valid,
    input  logic [`STL_CTX_W-1:0]                     in_ctx,
    input  logic                                      ecc_inject_arm,
    input  logic                                      ecc_inject_done,
    input  logic                                      way_write_any,
    input  logic [`STL_LOC_WAYS*`STL_ENT_W-1:0]       view_way_data,
    input  logic [`STL_LOC_WAYS-1:0]                  view_way_lost,
    input  logic [BKT_W-1:0]                          wb_bkt_a,
    input  logic [BKT_W-1:0]                          wb_bkt_b,
    input  logic [`STL_LOC_N-1:0]                     wb_new,
    input  logic [`STL_ENT_W-1:0]                     wb_entry,
    input  logic                                      wb_new_flow,
    input  logic [`STL_LOC_N-1:0]                     wb_inv,
    input  logic [`STL_LOC_WAYS-1:0]                  wb_scrub,
    input  logic [`STL_LOC_WAYS*`STL_ENT_W-1:0]       wb_scrub_data,
    input  logic                                      out_valid,
    input  logic [`STL_CTX_W-1:0]                     out_ctx,
    input  logic                                      out_need_sel
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int ENT_W   = `STL_ENT_W;
    localparam int WAYS    = `STL_LOC_WAYS;
    localparam int BUCKETS = 1 << BKT_W;
    localparam int TO_VIEW = 11;

    // ------------------------------------------------------------------------
    // Operations in flight, from L2
    // ------------------------------------------------------------------------
    logic                  valid_pipe [TO_VIEW+1];
    logic [`STL_CTX_W-1:0] ctx_pipe   [TO_VIEW+1];

    always_ff @(posedge clk) begin
        valid_pipe[0] <= !rst && in_valid;
        ctx_pipe[0]   <= in_ctx;
        for (int j = 1; j <= TO_VIEW; j++) begin
            valid_pipe[j] <= !rst && valid_pipe[j-1];
            ctx_pipe[j]   <= ctx_pipe[j-1];
        end
    end

    // ------------------------------------------------------------------------
    // Shadow of the table contents, written like the way RAMs
    // ------------------------------------------------------------------------
    // The sweep clears one row of every way per clock, from row 0 after reset
    logic [ENT_W-1:0] shadow [2][BUCKETS][4];
    logic [BKT_W-1:0] sweep_row;

    always_ff @(posedge clk) begin
        if (rst) begin
            sweep_row <= '0;
        end else if (!ftab_init_done) begin
            sweep_row <= sweep_row + 1'b1;
        end
    end

    always_ff @(posedge clk) begin
        if (!rst && !ftab_init_done) begin
            for (int sub = 0; sub < 2; sub++) begin
                for (int way = 0; way < 4; way++) begin
                    shadow[sub][sweep_row][way] <= '0;
                end
            end
        end else if (!rst) begin
            for (int way = 0; way < WAYS; way++) begin
                if (wb_new[way]) begin
                    shadow[way / 4][(way < 4) ? wb_bkt_a : wb_bkt_b][way % 4] <= wb_entry;
                end else if (wb_inv[way]) begin
                    shadow[way / 4][(way < 4) ? wb_bkt_a : wb_bkt_b][way % 4] <= '0;
                end else if (wb_scrub[way]) begin
                    shadow[way / 4][(way < 4) ? wb_bkt_a : wb_bkt_b][way % 4] <=
                        wb_scrub_data[way*ENT_W +: ENT_W];
                end
            end
        end
    end

    // The view of an operation at L14 holds every write decided up to three
    // ahead of it. The shadow holds the same writes, so any difference is a
    // write that the merge lost.
    logic [BKT_W-1:0] view_bkt_a;
    logic [BKT_W-1:0] view_bkt_b;
    logic [WAYS-1:0]  view_mismatch;
    logic             view_check;

    assign view_bkt_a = ctx_pipe[TO_VIEW][`STL_CTX_BKT_A];
    assign view_bkt_b = ctx_pipe[TO_VIEW][`STL_CTX_BKT_B];

    // Compared at the clock edge, because a combinational read of the whole
    // shadow array is re-evaluated on every write and slows simulation tenfold
    always_ff @(posedge clk) begin
        view_check <= !rst && valid_pipe[TO_VIEW];
        for (int way = 0; way < WAYS; way++) begin
            view_mismatch[way] <= !view_way_lost[way] &&
                view_way_data[way*ENT_W +: ENT_W] !=
                shadow[way / 4][(way < 4) ? view_bkt_a : view_bkt_b][way % 4];
        end
    end

    // ------------------------------------------------------------------------
    // Injection
    // ------------------------------------------------------------------------
    logic injected;

    always_ff @(posedge clk) begin
        if (rst || !ecc_inject_arm) begin
            injected <= 1'b0;
        end else if (ecc_inject_done) begin
            injected <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    init_done_holds: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ftab_init_done |=> ftab_init_done);

    no_operation_before_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        in_valid |-> ftab_init_done);

    fixed_latency: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid == valid_pipe[3] && (!out_valid || out_ctx == ctx_pipe[3]));

    selection_only_for_lookups: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel |-> !out_ctx[`STL_CTX_SCAN] && out_ctx[`STL_CTX_PVALID]);

    one_new_entry: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        $onehot0(wb_new));

    new_entry_is_valid: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        wb_new != '0 |-> wb_entry[`STL_ENT_VALID]);

    new_flow_has_entry: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        wb_new_flow |-> wb_new != '0);

    scrub_alone: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (wb_scrub & (wb_new[WAYS-1:0] | wb_inv[WAYS-1:0])) == '0);

    no_write_in_sweep: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !ftab_init_done |-> wb_new == '0 && wb_inv == '0 && wb_scrub == '0);

    way_write_seen: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        way_write_any == (!ftab_init_done || wb_new[WAYS-1:0] != '0 ||
                          wb_inv[WAYS-1:0] != '0 || wb_scrub != '0));

    no_write_lost: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        view_check |-> view_mismatch == '0);

    one_injection_per_arm: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ecc_inject_done |-> !injected);

    // ------------------------------------------------------------------------
    // Cover points
    // ------------------------------------------------------------------------
    stash_written: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        wb_new[`STL_LOC_N-1:`STL_LOC_STASH_LSB] != '0);

    several_ways_invalidated: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        $countones(wb_inv[WAYS-1:0]) >= 2);

    speculative_selection: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel);

    flowlet_pool_selection: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_ctx[`STL_CTX_GAP] != '0);

endmodule
