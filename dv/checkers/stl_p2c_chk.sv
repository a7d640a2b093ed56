// ============================================================================
// stl_p2c_chk.sv : assertions of the sampler
// ============================================================================
`include "stl_defs.vh"

module stl_p2c_chk #(
    parameter HAS_TREE = `STL_DEF_HAS_TREE,
    parameter SLOT_W   = `STL_DEF_SLOT_W
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        in_valid,
    input  logic [`STL_CTX_W-1:0]       in_ctx,
    input  logic                        in_need_sel,
    input  logic                        sample_start,
    input  logic [`STL_BANKS-1:0]       list_rd_en,
    input  logic [`STL_BANKS-1:0]       state_rd_en,
    input  logic [(1<<SLOT_W)-1:0]      up_map0,
    input  logic [(1<<SLOT_W)-1:0]      up_map1,
    input  logic [(1<<SLOT_W)-1:0]      full_map0,
    input  logic [(1<<SLOT_W)-1:0]      full_map1,
    input  logic [3:0]                  full_chg_valid,
    input  logic [4*SLOT_W-1:0]         full_chg_slot,
    input  logic [3:0]                  full_chg_old0,
    input  logic [3:0]                  full_chg_old1,
    input  logic                        out_valid,
    input  logic [`STL_VIEW_COPIES-1:0] out_valid_copy,
    input  logic [`STL_CTX_W-1:0]       out_ctx,
    input  logic                        out_need_sel,
    input  logic [2:0]                  out_sel_status,
    input  logic [SLOT_W-1:0]           out_sel_slot
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int STAGES = 8;

    // Clocks from the class stage, which reads the full maps, to the output
    localparam int FULL_AGE = 5;

    // Edges since reset
    // Bit n is set when none of the last n edges was a reset edge. A disable
    // condition reads current values, in which a register already holds what
    // this edge stored, so the bits are read there through $sampled.
    logic [FULL_AGE:1] past_valid;

    always_ff @(posedge clk) begin
        if (rst) begin
            past_valid <= '0;
        end else begin
            past_valid <= {past_valid[FULL_AGE-1:1], 1'b1};
        end
    end

    // ------------------------------------------------------------------------
    // Lookups in flight
    // ------------------------------------------------------------------------
    typedef struct packed {
        logic                  valid;
        logic                  need;
        logic [`STL_CTX_W-1:0] ctx;
    } lookup_t;

    lookup_t flight [STAGES];

    always_ff @(posedge clk) begin
        if (rst) begin
            for (int j = 0; j < STAGES; j++) begin
                flight[j].valid <= 1'b0;
                flight[j].need  <= 1'b0;
            end
        end else begin
            flight[0] <= '{valid: in_valid, need: in_valid && in_need_sel, ctx: in_ctx};
            for (int j = 1; j < STAGES; j++) begin
                flight[j] <= flight[j-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Full maps of the last clocks and their change records
    // ------------------------------------------------------------------------
    logic [(1<<SLOT_W)-1:0] full_seen0 [1:FULL_AGE];
    logic [(1<<SLOT_W)-1:0] full_seen1 [1:FULL_AGE];
    logic [(1<<SLOT_W)-1:0] chg_named;
    logic                   chg_old_wrong;

    always_ff @(posedge clk) begin
        full_seen0[1] <= full_map0;
        full_seen1[1] <= full_map1;
        for (int j = 2; j <= FULL_AGE; j++) begin
            full_seen0[j] <= full_seen0[j-1];
            full_seen1[j] <= full_seen1[j-1];
        end
    end

    // Pool ranges, per copy, of the lookups that are between the class stage
    // and the word fetch of the ring. A lookup reads the full bits of its own
    // range only, so a commit of another pool may change the same copy
    // elsewhere without a record.
    logic [(1<<SLOT_W)-1:0]     range_between0;
    logic [(1<<SLOT_W)-1:0]     range_between1;
    logic [(1<<SLOT_W)-1:0]     between_slots;
    logic [`STL_EPOCH_W-1:0]    between_epoch;
    logic [`STL_SLOT_MAX_W-1:0] between_base;
    logic [3:0]                 between_size;

    always_comb begin
        range_between0 = '0;
        range_between1 = '0;
        for (int j = 3; j <= 4; j++) begin
            between_epoch = flight[j].ctx[`STL_CTX_EPOCH];
            between_base  = flight[j].ctx[`STL_CTX_BASE];
            between_size  = flight[j].ctx[`STL_CTX_SIZE_LOG];
            between_slots = ~({(1 << SLOT_W){1'b1}} << (1 << between_size)) << between_base;
            if (flight[j].need && between_epoch[0]) begin
                range_between1 = range_between1 | between_slots;
            end else if (flight[j].need) begin
                range_between0 = range_between0 | between_slots;
            end
        end
    end

    always_comb begin
        chg_named     = '0;
        chg_old_wrong = 1'b0;
        for (int r = 0; r < 4; r++) begin
            if (full_chg_valid[r]) begin
                chg_named[full_chg_slot[r*SLOT_W +: SLOT_W]] = 1'b1;
                if (full_chg_old0[r] != full_seen0[1][full_chg_slot[r*SLOT_W +: SLOT_W]] ||
                    full_chg_old1[r] != full_seen1[1][full_chg_slot[r*SLOT_W +: SLOT_W]]) begin
                    chg_old_wrong = 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Fields of the lookup reading the lists and of the one leaving
    // ------------------------------------------------------------------------
    logic [`STL_BANKS*`STL_LEN_W-1:0] lens;
    logic [1:0]                       dsel;
    logic [`STL_EPOCH_W-1:0]          epoch;
    logic [`STL_SLOT_MAX_W-1:0]       base;
    logic [3:0]                       size_log;
    logic [12:0]                      upcnt;
    logic                             policy;
    logic [`STL_BANKS-1:0]            nonempty;
    logic                             in_pool;
    logic                             member_up;
    logic                             member_full;
    logic                             member_status;

    always_comb begin
        lens     = flight[0].ctx[`STL_CTX_LENS];
        dsel     = flight[0].ctx[`STL_CTX_DSEL];
        epoch    = out_ctx[`STL_CTX_EPOCH];
        base     = out_ctx[`STL_CTX_BASE];
        size_log = out_ctx[`STL_CTX_SIZE_LOG];
        upcnt    = out_ctx[`STL_CTX_UPCNT];
        policy   = out_ctx[`STL_CTX_POLICY];
        for (int b = 0; b < `STL_BANKS; b++) begin
            nonempty[b] = lens[b*`STL_LEN_W +: `STL_LEN_W] != '0;
        end
        in_pool       = ((`STL_SLOT_MAX_W'(out_sel_slot) ^ base) >> size_log) == '0;
        member_up     = epoch[0] ? up_map1[out_sel_slot] : up_map0[out_sel_slot];
        member_full   = epoch[0] ? full_seen1[FULL_AGE][out_sel_slot] :
                                   full_seen0[FULL_AGE][out_sel_slot];
        member_status = out_sel_status inside {`STL_STS_P2C, `STL_STS_ROOT, `STL_STS_FALLBACK};
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    sample_start_is_need: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sample_start == (in_valid && in_need_sel));

    fixed_latency: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid == flight[STAGES-1].valid &&
        (!out_valid || (out_ctx == flight[STAGES-1].ctx && out_need_sel == flight[STAGES-1].need)));

    lists_read_for_selection: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        list_rd_en != '0 |-> flight[0].need);

    // The context of stage 1 is loaded only with a valid lookup, so the
    // list and choice fields mean nothing without one.
    lists_read_non_empty: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        flight[0].need |-> (list_rd_en & ~nonempty) == '0);

    at_most_d_reads: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        flight[0].need |-> $countones(list_rd_en) <= (2 << dsel));

    state_read_follows_list: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || !$sampled(past_valid[1]))
        state_rd_en == $past(list_rd_en));

    status_known: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel |->
        out_sel_status inside {`STL_STS_P2C, `STL_STS_ROOT, `STL_STS_FALLBACK, `STL_STS_EMPTY,
                               `STL_STS_LIMIT});

    limit_needs_up_members: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_sel_status == `STL_STS_LIMIT |-> upcnt != '0 &&
        out_sel_slot == '0);

    // The maps of the class stage are the ones that the ring and the root
    // check must see as well
    member_not_full: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || !$sampled(past_valid[FULL_AGE]))
        out_valid && out_need_sel && member_status |-> !member_full);

    // The count unit names every full bit it changes in the range and copy
    // of a lookup between its two reads of the maps, with the value before
    // the change, or the ring and root cannot undo it
    full_change_records: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || !$sampled(past_valid[1]))
        !chg_old_wrong);

    full_changes_named: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || !$sampled(past_valid[1]))
        ((full_map0 ^ full_seen0[1]) & range_between0 & ~chg_named) == '0 &&
        ((full_map1 ^ full_seen1[1]) & range_between1 & ~chg_named) == '0);

    empty_pool_is_empty: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && upcnt == '0 |-> out_sel_status == `STL_STS_EMPTY);

    member_in_pool_and_up: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && member_status |-> in_pool && member_up);

    sampler_only_in_p2c_pools: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_sel_status == `STL_STS_P2C |-> policy == `STL_POLICY_P2C);

    no_root_without_tree: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        HAS_TREE == 0 && out_valid && out_need_sel |-> out_sel_status != `STL_STS_ROOT);

    valid_copies_agree: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid_copy == {`STL_VIEW_COPIES{out_valid}});

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    sampled_p2c: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_sel_status == `STL_STS_P2C);

    took_root: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_sel_status == `STL_STS_ROOT);

    took_ring: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_sel_status == `STL_STS_FALLBACK);

    found_limit: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        out_valid && out_need_sel && out_sel_status == `STL_STS_LIMIT);

    eight_candidates: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        list_rd_en == '1);

endmodule
