// ============================================================================
// stl_load_chk.sv : assertions of the load banks and member maps
// ============================================================================
`include "stl_defs.vh"

module stl_load_chk #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    load_init_done,
    input  logic [(1<<SLOT_W)-1:0]  up_map0,
    input  logic [(1<<SLOT_W)-1:0]  up_map1,
    input  logic [(1<<SLOT_W)-1:0]  keep_map0,
    input  logic [(1<<SLOT_W)-1:0]  keep_map1,
    input  logic                    pend_inc_valid,
    input  logic [SLOT_W-1:0]       pend_inc_slot,
    input  logic                    inc_valid,
    input  logic                    inc_zero,
    input  logic [`STL_PEND_W-1:0]  inc_next,
    input  logic                    tel_wr_valid,
    input  logic                    tel_wr_ready,
    input  logic                    tel_wr_kind,
    input  logic [SLOT_W-1:0]       tel_wr_slot,
    input  logic                    tel_wr_load_en,
    input  logic [`STL_LOAD_W-1:0]  tel_wr_load,
    input  logic                    tree_upd_valid,
    input  logic [POOL_W-1:0]       tree_upd_pool,
    input  logic                    tree_upd_root_en,
    input  logic [`STL_LEVEL_W-1:0] tree_upd_level,
    input  logic [`STL_TVAL_W-1:0]  tree_upd_value
);

    localparam int INIT_LIMIT  = (1 << SLOT_W) + 64;
    localparam int STALL_LIMIT = 4;

    // ------------------------------------------------------------------------
    // Reference counters
    // ------------------------------------------------------------------------
    int  init_clocks;
    int  stall_clocks;
    logic tel_clear;

    assign tel_clear = tel_wr_valid && tel_wr_ready && (tel_wr_kind == `STL_TW_ACCEPT);

    always_ff @(posedge clk) begin
        if (rst) begin
            init_clocks  <= 0;
            stall_clocks <= 0;
        end else begin
            if (!load_init_done) begin
                init_clocks <= init_clocks + 1;
            end
            if (tel_wr_valid && !tel_wr_ready && load_init_done) begin
                stall_clocks <= stall_clocks + 1;
            end else begin
                stall_clocks <= 0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Initialization
    // ------------------------------------------------------------------------
    init_within_bound: assert property (@(posedge clk) disable iff (rst)
        init_clocks <= INIT_LIMIT);

    init_stays_done: assert property (@(posedge clk) disable iff (rst)
        load_init_done |=> load_init_done);

    no_telemetry_before_init: assert property (@(posedge clk) disable iff (rst)
        !load_init_done |-> !tel_wr_ready);

    // ------------------------------------------------------------------------
    // Telemetry writes and pending increments
    // ------------------------------------------------------------------------
    telemetry_never_starved: assert property (@(posedge clk) disable iff (rst)
        stall_clocks < STALL_LIMIT);

    telemetry_held_while_stalled: assert property (@(posedge clk) disable iff (rst)
        tel_wr_valid && !tel_wr_ready |=>
            tel_wr_valid && $stable(tel_wr_kind) && $stable(tel_wr_slot) &&
            $stable(tel_wr_load_en) && $stable(tel_wr_load));

    increment_always_taken: assert property (@(posedge clk) disable iff (rst)
        pend_inc_valid && load_init_done |=> inc_valid);

    clear_then_increment: assert property (@(posedge clk) disable iff (rst)
        pend_inc_valid && load_init_done && tel_clear && (tel_wr_slot == pend_inc_slot) |=>
            inc_zero && (inc_next == `STL_PEND_W'(1)));

    // ------------------------------------------------------------------------
    // Maps and tree updates
    // ------------------------------------------------------------------------
    up_implies_keep: assert property (@(posedge clk) disable iff (rst)
        ((up_map0 & ~keep_map0) == '0) && ((up_map1 & ~keep_map1) == '0));

    tree_update_after_init: assert property (@(posedge clk) disable iff (rst)
        tree_upd_valid |-> load_init_done);

    tree_update_fields: assert property (@(posedge clk) disable iff (rst)
        tree_upd_valid |->
            (tree_upd_value[`STL_TVAL_W-1 -: `STL_CLASS_W] != 2'd3) &&
            (tree_upd_level <= SLOT_W) &&
            (tree_upd_root_en || (tree_upd_level == '0 && tree_upd_pool == '0)));

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    telemetry_stalled: cover property (@(posedge clk) disable iff (rst)
        tel_wr_valid && !tel_wr_ready && load_init_done);

    clear_meets_increment: cover property (@(posedge clk) disable iff (rst)
        pend_inc_valid && tel_clear && (tel_wr_slot == pend_inc_slot));

    increment_back_to_back: cover property (@(posedge clk) disable iff (rst)
        pend_inc_valid ##1 pend_inc_valid && $stable(pend_inc_slot));

endmodule
