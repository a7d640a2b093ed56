// ============================================================================
// stl_ttree_chk.sv : assertions of the winner tree
// ============================================================================
`include "stl_defs.vh"

module stl_ttree_chk #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    ttree_init_done,
    input  logic                    upd_valid,
    input  logic [SLOT_W-1:0]       upd_slot,
    input  logic [POOL_W-1:0]       upd_pool,
    input  logic                    upd_root_en,
    input  logic [`STL_LEVEL_W-1:0] upd_level,
    input  logic [`STL_TVAL_W-1:0]  upd_value,
    input  logic                    root_wr_en,
    input  logic [POOL_W-1:0]       root_wr_pool,
    input  logic [`STL_NODE_W-1:0]  root_wr_node
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int N_SLOTS = 1 << SLOT_W;
    localparam int STAGES  = 2 * SLOT_W + 2;
    localparam int LAST    = STAGES - 1;
    localparam int SLOT_F  = `STL_SLOT_MAX_W;
    localparam logic [`STL_TVAL_W-1:0] IDLE_VALUE = {`STL_CLASS_OUT, {`STL_LOAD_W{1'b1}}};

    // ------------------------------------------------------------------------
    // Reference leaves and updates in flight
    // ------------------------------------------------------------------------
    typedef struct packed {
        logic                    valid;
        logic [SLOT_W-1:0]       slot;
        logic [POOL_W-1:0]       pool;
        logic                    root_en;
        logic [`STL_LEVEL_W-1:0] level;
    } update_t;

    logic [`STL_TVAL_W-1:0]  leaf       [N_SLOTS];
    logic                    leaf_fed   [N_SLOTS];
    logic                    leaf_pooled[N_SLOTS];
    logic [POOL_W-1:0]       leaf_pool  [N_SLOTS];
    logic [`STL_LEVEL_W-1:0] leaf_level [N_SLOTS];
    update_t                 flight     [STAGES];
    update_t                 accepted;

    assign accepted = '{valid: upd_valid && ttree_init_done, slot: upd_slot, pool: upd_pool,
                        root_en: upd_root_en, level: upd_level};

    always_ff @(posedge clk) begin
        if (rst) begin
            for (int s = 0; s < N_SLOTS; s++) begin
                leaf[s]     <= IDLE_VALUE;
                leaf_fed[s] <= 1'b0;
            end
            for (int j = 0; j < STAGES; j++) begin
                flight[j].valid <= 1'b0;
            end
        end else begin
            if (accepted.valid) begin
                leaf[upd_slot]        <= upd_value;
                leaf_fed[upd_slot]    <= 1'b1;
                leaf_pooled[upd_slot] <= upd_root_en;
                leaf_pool[upd_slot]   <= upd_pool;
                leaf_level[upd_slot]  <= upd_level;
            end
            flight[0] <= accepted;
            for (int j = 1; j < STAGES; j++) begin
                flight[j] <= flight[j-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Expected root of the update writing one
    // ------------------------------------------------------------------------
    // The root must be the argmin of its range when every slot of the range
    // was last fed as a member of that pool at that level (or never fed) and
    // no other update of the range is still in flight. Pools being re-cut are
    // skipped until they settle.
    update_t                 writer;
    logic [SLOT_W-1:0]       range_base;
    logic                    range_settled;
    logic [`STL_NODE_W-1:0]  range_min;
    logic [SLOT_W-1:0]       member;

    assign writer = flight[LAST];

    // Only the slots of the writer's range are read, and only while a root
    // writer is at the last stage, because the block wakes on every leaf write.
    always_comb begin
        range_base    = writer.slot & ~((SLOT_W'(1) << writer.level) - 1'b1);
        range_settled = writer.valid && writer.root_en && writer.level <= SLOT_W;
        range_min     = '1;
        member        = '0;
        if (range_settled) begin
            for (int i = 0; i < (1 << writer.level); i++) begin
                member = range_base | SLOT_W'(i);
                if (leaf_fed[member] && !(leaf_pooled[member] && leaf_pool[member] == writer.pool &&
                                          leaf_level[member] == writer.level)) begin
                    range_settled = 1'b0;
                end
                if ({leaf[member], SLOT_F'(member)} < range_min) begin
                    range_min = {leaf[member], SLOT_F'(member)};
                end
            end
            for (int j = 0; j < LAST; j++) begin
                if (flight[j].valid && ((flight[j].slot ^ range_base) >> writer.level) == '0) begin
                    range_settled = 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    no_update_before_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        upd_valid |-> ttree_init_done);

    level_in_tree: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        upd_valid |-> upd_level <= SLOT_W);

    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ttree_init_done |=> ttree_init_done);

    // A reset within the sweep starts it again
    init_within_sweep: assert property (@(posedge clk) disable iff (rst)
        $fell(rst) |-> ##[0:N_SLOTS] ttree_init_done);

    root_written_in_order: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        root_wr_en == (writer.valid && writer.root_en) &&
        (!root_wr_en || root_wr_pool == writer.pool));

    root_is_argmin: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        root_wr_en && range_settled |-> root_wr_node == range_min);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    logic [SLOT_W-1:0] meet;

    assign meet = flight[0].slot ^ flight[1].slot;

    meet_below_root: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        flight[0].valid && flight[1].valid && flight[0].root_en && flight[1].root_en &&
        flight[0].pool == flight[1].pool && flight[0].level >= 2 &&
        (meet >> (flight[0].level - 2)) == 1);

    settled_root_write: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        root_wr_en && range_settled);

endmodule
