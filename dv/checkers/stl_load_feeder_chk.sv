// ============================================================================
// stl_load_feeder_chk.sv : assertions of the dirty map and tree feeder
// ============================================================================
`include "stl_defs.vh"

module stl_load_feeder_chk #(
    parameter SLOT_W = `STL_DEF_SLOT_W
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    init_active,
    input  logic [(1<<SLOT_W)-1:0]  dirty,
    input  logic                    pick_valid,
    input  logic [SLOT_W-1:0]       pick_slot,
    input  logic [2:0]              mark_valid,
    input  logic                    tree_upd_valid
);

    localparam int N_SLOTS = 1 << SLOT_W;

    // A bound on the wait of one dirty slot: one pass over every slot at two
    // clocks a slot, plus the pipeline
    localparam int WAIT_LIMIT = 2 * N_SLOTS + 64;

    int oldest_wait;

    // Clocks that slot 0 has waited since its last pick, as a sample of the
    // whole map
    always_ff @(posedge clk) begin
        if (rst || !dirty[0] || (pick_valid && (pick_slot == '0))) begin
            oldest_wait <= 0;
        end else begin
            oldest_wait <= oldest_wait + 1;
        end
    end

    picked_slot_was_dirty: assert property (@(posedge clk) disable iff (rst)
        pick_valid |-> dirty[pick_slot]);

    nothing_during_init: assert property (@(posedge clk) disable iff (rst)
        init_active |-> !pick_valid && (mark_valid == '0) && !tree_upd_valid);

    dirty_slot_served: assert property (@(posedge clk) disable iff (rst)
        oldest_wait < WAIT_LIMIT);

    slot_marked_twice: cover property (@(posedge clk) disable iff (rst)
        pick_valid && (mark_valid != '0));

endmodule
