// ============================================================================
// stl_load_feeder_chk.sv : assertions of the dirty map and tree feeder
// ============================================================================
`include "stl_defs.vh"

module stl_load_feeder_chk #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter MARKS  = 3,
    parameter SENT_W = 32
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    init_active,
    input  logic [(1<<SLOT_W)-1:0]  dirty,
    input  logic                    pick_valid,
    input  logic [SLOT_W-1:0]       pick_slot,
    input  logic [MARKS-1:0]        mark_valid,
    input  logic [(1<<SLOT_W)-1:0]  full_map0,
    input  logic [(1<<SLOT_W)-1:0]  full_map1,
    input  logic                    tree_upd_valid,
    input  logic [SENT_W-1:0]       sent_init,
    input  logic                    last_valid,
    input  logic [SLOT_W-1:0]       last_slot,
    input  logic [SENT_W-1:0]       last_entry,
    input  logic [SENT_W-1:0]       last_sent,
    input  logic                    read_valid,
    input  logic [`STL_PEND_W-1:0]  read_half0,
    input  logic [`STL_PEND_W-1:0]  read_half1,
    input  logic [`STL_PEND_W-1:0]  read_pend,
    input  logic [`STL_LOAD_W-1:0]  read_load,
    input  logic [`STL_LOAD_W-1:0]  read_ecn,
    input  logic                    read_depth_on,
    input  logic                    read_ecn_on,
    input  logic [3:0]              read_gain,
    input  logic [`STL_PEND_W-1:0]  key_pend,
    input  logic                    key_valid,
    input  logic [`STL_LOAD_W-1:0]  key
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int N_SLOTS = 1 << SLOT_W;

    // A bound on the wait of one dirty slot: one pass over every slot at two
    // clocks a slot, plus the pipeline
    localparam int WAIT_LIMIT = 2 * N_SLOTS + 64;

    int oldest_wait;

    // Last value sent to the tree per slot
    // A disable condition reads current values, in which sent_known and
    // full_known already hold what this edge stored, so the checks read
    // them through $sampled.
    logic [SENT_W-1:0] sent_model [1 << SLOT_W];
    logic              sent_known;

    always_ff @(posedge clk) begin
        if (rst) begin
            sent_known <= 1'b0;
        end else if (init_active && !sent_known) begin
            sent_known <= 1'b1;
            for (int slot = 0; slot < N_SLOTS; slot++) begin
                sent_model[slot] <= sent_init;
            end
        end else if (last_valid && (last_entry != last_sent)) begin
            sent_model[last_slot] <= last_entry;
        end
    end

    // Clocks that slot 0 has waited since its last pick, as a sample of the
    // whole map
    always_ff @(posedge clk) begin
        if (rst || !dirty[0] || (pick_valid && (pick_slot == '0))) begin
            oldest_wait <= 0;
        end else begin
            oldest_wait <= oldest_wait + 1;
        end
    end

    // Full maps of the last two clocks
    logic [(1<<SLOT_W)-1:0] full_last0;
    logic [(1<<SLOT_W)-1:0] full_last1;
    logic [(1<<SLOT_W)-1:0] full_older0;
    logic [(1<<SLOT_W)-1:0] full_older1;
    logic [1:0]             full_known;

    always_ff @(posedge clk) begin
        full_last0  <= full_map0;
        full_last1  <= full_map1;
        full_older0 <= full_last0;
        full_older1 <= full_last1;
        if (rst || init_active) begin
            full_known <= 2'b00;
        end else begin
            full_known <= {full_known[0], 1'b1};
        end
    end

    // A full bit that changed in either copy leaves its slot dirty, so the
    // tree learns the slot's new class
    full_change_marks_slot: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || !$sampled(full_known[1]))
        (((full_last0 ^ full_older0) | (full_last1 ^ full_older1)) & ~dirty) == '0);

    picked_slot_was_dirty: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        pick_valid |-> dirty[pick_slot]);

    nothing_during_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        init_active |-> !pick_valid && (mark_valid == '0) && !tree_upd_valid);

    dirty_slot_served: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        oldest_wait < WAIT_LIMIT);

    // The sent copy read back at the last stage, through the forwarding of
    // sends still in flight, must be the last value sent for the slot. An
    // update equal to a stale copy would otherwise be dropped for good.
    sent_copy_current: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || !$sampled(sent_known))
        last_valid |-> last_sent == sent_model[last_slot]);

    // The tree term is the saturated sum of both generations
    pend_sum_saturates: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        read_valid |-> (read_pend >= read_half0) && (read_pend >= read_half1) &&
                       ((read_pend == 8'hFF) || ({1'b0, read_pend} == {1'b0, read_half0} + {1'b0, read_half1})));

    // The tree key is C of the pool's active settings plus the pending term,
    // each term as the specification writes it
    function automatic logic [`STL_LOAD_W-1:0] combined_load(
        input logic [`STL_LOAD_W-1:0] load,
        input logic [`STL_LOAD_W-1:0] ecn,
        input logic                   depth_on,
        input logic                   ecn_on,
        input logic [3:0]             gain
    );
        longint ecn_term;
        longint sum;

        ecn_term = (longint'(ecn) << gain) >> 8;
        if (ecn_term > 65535) begin
            ecn_term = 65535;
        end
        sum = (depth_on ? longint'(load) : 0) + (ecn_on ? ecn_term : 0);
        return (sum > 65535) ? 16'hFFFF : sum[15:0];
    endfunction

    logic [`STL_LOAD_W-1:0] read_combined;

    always_comb begin
        read_combined = combined_load(read_load, read_ecn, read_depth_on, read_ecn_on, read_gain);
    end

    tree_key_exact: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        read_valid |=> key_valid &&
            key == ((longint'($past(read_combined)) + key_pend > 65535) ? 16'hFFFF :
                    16'($past(read_combined) + key_pend)));

    ecn_in_tree_key: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        read_valid && read_ecn_on && read_ecn != '0);

    slot_resent_in_flight: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        last_valid && (last_entry != last_sent) ##[1:4] last_valid && $stable(last_slot));

    slot_marked_twice: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        pick_valid && (mark_valid != '0));

endmodule
