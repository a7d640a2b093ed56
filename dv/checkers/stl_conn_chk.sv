// ============================================================================
// stl_conn_chk.sv : assertions of the live count store
// ============================================================================
`include "stl_defs.vh"

module stl_conn_chk #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter CNT_W  = `STL_CONN_CNT_W,
    parameter LIM_W  = `STL_CONN_LIM_W
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              conn_init_done,

    // Updates of this clock's time and the configuration bus
    input  logic [2:0]                        upd_valid,
    input  logic [3*SLOT_W-1:0]               upd_slot,
    input  logic                              cfg_valid,
    input  logic [`STL_CFG_KIND_W-1:0]        cfg_kind,
    input  logic                              cfg_copy,
    input  logic [`STL_CFG_ADDR_W-1:0]        cfg_addr,
    input  logic [`STL_CFG_DATA_W-1:0]        cfg_data,

    // Ramp period and time
    input  logic [31:0]                       ramp_period,
    input  logic [15:0]                       ramp_time,

    // Lane operations and results
    input  logic                              act_e,
    input  logic [SLOT_W-1:0]                 visit_e_slot,
    input  logic                              act_o,
    input  logic [SLOT_W-1:0]                 wk1_odd_slot,
    input  logic                              so_valid,
    input  logic [SLOT_W-1:0]                 so_slot,
    input  logic [2:0]                        lane_done_valid,
    input  logic [3*CNT_W-1:0]                lane_done_count,
    input  logic                              walk_e_done,
    input  logic [CNT_W-1:0]                  walk_e_count,
    input  logic                              walk_o_done,
    input  logic [CNT_W-1:0]                  walk_o_count,
    input  logic                              so_done,
    input  logic [SLOT_W-1:0]                 so_done_slot,
    input  logic [CNT_W-1:0]                  so_count,
    input  logic                              so_recompute,
    input  logic                              copy_valid,
    input  logic [SLOT_W-1:0]                 land_slot,

    // State
    input  logic [`STL_CONN_STAGE_W-1:0]      stage_map [0:(1<<SLOT_W)-1],
    input  logic [(1<<SLOT_W)-1:0]            full_map0,
    input  logic [(1<<SLOT_W)-1:0]            full_map1,
    input  logic [3:0]                        full_chg_valid,
    input  logic [4*SLOT_W-1:0]               full_chg_slot,
    input  logic [3:0]                        full_chg_old0,
    input  logic [3:0]                        full_chg_old1,
    input  logic [1:0]                        rq_valid_reg,
    input  logic                              rq_push,
    input  logic                              rq_take,
    input  logic                              win_rd_valid,
    input  logic                              win_rd_done,
    input  logic [LIM_W-1:0]                  win_limit0,
    input  logic [LIM_W-1:0]                  win_limit1,
    input  logic [2:0]                        win_stage,
    input  logic                              win_ramping,
    input  logic                              win_armed,
    input  logic [2:0]                        win_ramp,
    input  logic                              win_full0,
    input  logic                              win_full1,
    input  logic [CNT_W-1:0]                  win_count
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    // Reset at the last edge
    // A disable condition reads current values, in which this register
    // already holds the rst of this edge, so it is read there through $sampled.
    logic reset_past;

    always_ff @(posedge clk) begin
        reset_past <= rst;
    end

    localparam int N_SLOTS = 1 << SLOT_W;
    localparam int SETTLE  = 8;

    function automatic logic [LIM_W-1:0] effective(input logic [LIM_W-1:0] limit,
                                                   input logic [2:0] stage);
        logic [LIM_W-1:0] scaled;
        scaled = limit >> (3'd4 - ((stage > 3'd4) ? 3'd4 : stage));
        return (limit == '0) ? '0 : (scaled == '0) ? LIM_W'(1) : scaled;
    endfunction

    function automatic logic full_of(input logic [CNT_W-1:0] count, input logic [LIM_W-1:0] limit,
                                     input logic [2:0] stage);
        return (limit != '0) && (count >= CNT_W'(effective(limit, stage)));
    endfunction

    // ------------------------------------------------------------------------
    // Reference counts and limits
    // ------------------------------------------------------------------------
    // ref_count holds each slot's count after the changes up to the last
    // time. The changes of this clock's time are the three updates and the
    // slot word taken at the edge that started the clock, whose clear wipes
    // the updates of its own time.
    logic [CNT_W-1:0]  ref_count [N_SLOTS];
    logic [LIM_W-1:0]  ref_limit [N_SLOTS][2];
    logic              cf_slot_word;
    logic              cf_add;
    logic              cf_clear_reg;
    logic              cf_copy_reg;
    logic [SLOT_W-1:0] cf_slot_reg;
    logic [LIM_W-1:0]  cf_limit_reg;

    always_ff @(posedge clk) begin
        cf_slot_word <= !rst && conn_init_done && cfg_valid && (cfg_kind == `STL_CFG_SLOT);
        cf_add       <= !rst && conn_init_done && cfg_valid && (cfg_kind == `STL_CFG_SLOT) &&
                        cfg_data[`STL_CFGS_RESET];
        cf_clear_reg <= cfg_data[`STL_CFGS_CLEAR];
        cf_copy_reg  <= cfg_copy;
        cf_slot_reg  <= cfg_addr[SLOT_W-1:0];
        cf_limit_reg <= LIM_W'(cfg_data[`STL_CFGS_LIMIT]);
    end

    function automatic logic [CNT_W-1:0] count_now(input logic [SLOT_W-1:0] slot);
        logic [CNT_W-1:0] count;
        count = ref_count[slot];
        if (upd_valid[0] && upd_slot[0 +: SLOT_W] == slot) count = count + 1'b1;
        if (upd_valid[1] && upd_slot[SLOT_W +: SLOT_W] == slot) count = count - 1'b1;
        if (upd_valid[2] && upd_slot[2*SLOT_W +: SLOT_W] == slot) count = count - 1'b1;
        if (cf_add && cf_clear_reg && cf_slot_reg == slot) count = '0;
        return count;
    endfunction

    function automatic logic [LIM_W-1:0] limit_now(input logic [SLOT_W-1:0] slot, input logic copy);
        if (cf_slot_word && cf_slot_reg == slot && cf_copy_reg == copy) begin
            return cf_limit_reg;
        end
        return ref_limit[slot][copy];
    endfunction

    always_ff @(posedge clk) begin
        if (rst) begin
            for (int s = 0; s < N_SLOTS; s++) begin
                ref_count[s]    <= '0;
                ref_limit[s][0] <= '0;
                ref_limit[s][1] <= '0;
            end
        end else begin
            for (int port = 0; port < 3; port++) begin
                if (upd_valid[port]) begin
                    ref_count[upd_slot[port*SLOT_W +: SLOT_W]] <= count_now(upd_slot[port*SLOT_W +: SLOT_W]);
                end
            end
            if (cf_add && cf_clear_reg) begin
                ref_count[cf_slot_reg] <= '0;
            end
            if (cf_slot_word) begin
                ref_limit[cf_slot_reg][cf_copy_reg] <= cf_limit_reg;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Counts every lane computes, three clocks after its first
    // ------------------------------------------------------------------------
    // Lanes 0 to 2 are the ports, 3 and 4 the walker's even and odd visits,
    // 5 the configuration and window lane.
    logic [5:0]       op_valid;
    logic [SLOT_W-1:0] op_slot [6];
    logic [5:0]       exp_valid [1:3];
    logic [CNT_W-1:0] exp_count [1:3][6];
    logic [5:0]       done_valid;
    logic [CNT_W-1:0] done_count [6];

    always_comb begin
        op_valid = {so_valid, act_o, act_e, upd_valid};
        for (int port = 0; port < 3; port++) begin
            op_slot[port] = upd_slot[port*SLOT_W +: SLOT_W];
        end
        op_slot[3] = visit_e_slot;
        op_slot[4] = wk1_odd_slot;
        op_slot[5] = so_slot;
        done_valid = {so_done, walk_o_done, walk_e_done, lane_done_valid};
        for (int port = 0; port < 3; port++) begin
            done_count[port] = lane_done_count[port*CNT_W +: CNT_W];
        end
        done_count[3] = walk_e_count;
        done_count[4] = walk_o_count;
        done_count[5] = so_count;
    end

    always_ff @(posedge clk) begin
        exp_valid[1] <= rst ? '0 : op_valid;
        exp_valid[2] <= rst ? '0 : exp_valid[1];
        exp_valid[3] <= rst ? '0 : exp_valid[2];
        for (int lane = 0; lane < 6; lane++) begin
            exp_count[1][lane] <= count_now(op_slot[lane]);
            exp_count[2][lane] <= exp_count[1][lane];
            exp_count[3][lane] <= exp_count[2][lane];
        end
    end

    generate
        for (genvar lane = 0; lane < 6; lane++) begin : g_lane
            lane_ends_in_four: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                done_valid[lane] == exp_valid[3][lane]);

            count_is_updates_applied: assert property (@(posedge clk) disable iff (rst || !reset_seen)
                done_valid[lane] |-> done_count[lane] == exp_count[3][lane]);
        end
    endgenerate

    window_count_is_reference: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || $sampled(reset_past))
        win_rd_done |-> win_count == $past(so_count));

    // ------------------------------------------------------------------------
    // Full bits, one slot per clock in turn
    // ------------------------------------------------------------------------
    // The count and limits of a slot's time t are compared with its full
    // bits after edge t + 4, where the stage map holds the stage of time t.
    // A slot word in the SETTLE times before t may still be recomputed.
    logic [SLOT_W-1:0] turn_slot;
    logic [SLOT_W-1:0] word_slot [SETTLE];
    logic [SETTLE-1:0] word_seen;
    logic              turn_quiet;

    always_comb begin
        turn_quiet = !(cf_slot_word && cf_slot_reg == turn_slot);
        for (int j = 0; j < SETTLE; j++) begin
            if (word_seen[j] && word_slot[j] == turn_slot) begin
                turn_quiet = 1'b0;
            end
        end
    end

    logic              turn_valid [1:4];
    logic [SLOT_W-1:0] turn_slot_d [1:4];
    logic [CNT_W-1:0]  turn_count [1:4];
    logic [LIM_W-1:0]  turn_limit [1:4][2];

    always_ff @(posedge clk) begin
        if (rst) begin
            turn_slot <= '0;
            word_seen <= '0;
            for (int j = 1; j <= 4; j++) begin
                turn_valid[j] <= 1'b0;
            end
        end else begin
            turn_slot     <= turn_slot + 1'b1;
            word_seen     <= {word_seen[SETTLE-2:0], cf_slot_word};
            turn_valid[1] <= turn_quiet && conn_init_done;
            for (int j = 2; j <= 4; j++) begin
                turn_valid[j] <= turn_valid[j-1];
            end
        end
        word_slot[0]     <= cf_slot_reg;
        turn_slot_d[1]   <= turn_slot;
        turn_count[1]    <= count_now(turn_slot);
        turn_limit[1][0] <= limit_now(turn_slot, 1'b0);
        turn_limit[1][1] <= limit_now(turn_slot, 1'b1);
        for (int j = 1; j < SETTLE; j++) begin
            word_slot[j] <= word_slot[j-1];
        end
        for (int j = 2; j <= 4; j++) begin
            turn_slot_d[j]   <= turn_slot_d[j-1];
            turn_count[j]    <= turn_count[j-1];
            turn_limit[j][0] <= turn_limit[j-1][0];
            turn_limit[j][1] <= turn_limit[j-1][1];
        end
    end

    logic [2:0] turn_stage;

    assign turn_stage = stage_map[turn_slot_d[4]];

    full0_follows_count: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        turn_valid[4] |-> full_map0[turn_slot_d[4]] ==
                          full_of(turn_count[4], turn_limit[4][0], turn_stage));

    full1_follows_count: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        turn_valid[4] |-> full_map1[turn_slot_d[4]] ==
                          full_of(turn_count[4], turn_limit[4][1], turn_stage));

    // ------------------------------------------------------------------------
    // Full-bit changes
    // ------------------------------------------------------------------------
    // Every bit that changes at an edge is a reported port or walker write,
    // a recompute after a configuration word, or a fold's copy, and a report
    // gives the bits before the edge.
    logic [N_SLOTS-1:0] map0_before;
    logic [N_SLOTS-1:0] map1_before;
    logic [N_SLOTS-1:0] allowed;
    logic               recompute_reg;
    logic               copy_reg;
    logic [SLOT_W-1:0]  recompute_slot_reg;
    logic [SLOT_W-1:0]  copy_slot_reg;

    always_ff @(posedge clk) begin
        map0_before        <= full_map0;
        map1_before        <= full_map1;
        recompute_reg      <= !rst && so_recompute;
        recompute_slot_reg <= so_done_slot;
        copy_reg           <= !rst && copy_valid;
        copy_slot_reg      <= land_slot;
    end

    always_comb begin
        allowed = '0;
        for (int lane = 0; lane < 4; lane++) begin
            if (full_chg_valid[lane]) begin
                allowed[full_chg_slot[lane*SLOT_W +: SLOT_W]] = 1'b1;
            end
        end
        if (recompute_reg) allowed[recompute_slot_reg] = 1'b1;
        if (copy_reg) allowed[copy_slot_reg] = 1'b1;
    end

    every_change_accounted: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || $sampled(reset_past))
        ((full_map0 ^ map0_before) & ~allowed) == '0 && ((full_map1 ^ map1_before) & ~allowed) == '0);

    generate
        for (genvar lane = 0; lane < 4; lane++) begin : g_change
            change_gives_old_bits: assert property (@(posedge clk)
                disable iff (rst || !reset_seen || $sampled(reset_past))
                full_chg_valid[lane] |->
                    full_chg_old0[lane] == map0_before[full_chg_slot[lane*SLOT_W +: SLOT_W]] &&
                    full_chg_old1[lane] == map1_before[full_chg_slot[lane*SLOT_W +: SLOT_W]]);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Queues, window and sweep
    // ------------------------------------------------------------------------
    recompute_queue_holds: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !(rq_valid_reg[1] && rq_push && !rq_take));

    logic win_open;

    always_ff @(posedge clk) begin
        if (rst) begin
            win_open <= 1'b0;
        end else if (win_rd_valid) begin
            win_open <= 1'b1;
        end else if (win_rd_done) begin
            win_open <= 1'b0;
        end
    end

    window_answers_request: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        win_rd_done |-> win_open);

    // A reset within the sweep starts it again
    init_within_sweep: assert property (@(posedge clk) disable iff (rst)
        $fell(rst) |-> ##[0:N_SLOTS/2 + 2] conn_init_done);

    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        conn_init_done |=> conn_init_done);

    // ------------------------------------------------------------------------
    // Reference ramps
    // ------------------------------------------------------------------------
    // The ramp state of time t is worked out in the clock after that time,
    // because a visit takes the ramp time of its own clock and the period of
    // the next. A visit acts on the state before the word of its own time,
    // and an add of that time overrides it. The walker reads a pair two
    // clocks ahead of its visits, so a visit one or two clocks after the
    // start of a ramp may wait for the next round, which 6.11 allows, and
    // the reference takes the unit's choice there. The ramp time is the
    // unit's own.
    logic [SLOT_W-1:0] walk_index;
    logic              cf_dirty;
    logic              cf_up_reg;
    logic [2:0]        cf_ramp_reg;

    always_ff @(posedge clk) begin
        walk_index  <= rst ? '0 : walk_index + 1'b1;
        cf_dirty    <= !rst && conn_init_done && cfg_valid && (cfg_kind == `STL_CFG_DIRTY);
        cf_up_reg   <= (cfg_data[`STL_CFGS_ADMIN] == `STL_ADMIN_UP);
        cf_ramp_reg <= cfg_data[`STL_CFGS_RAMP];
    end

    // Inputs of the last time
    logic              rp_slot_word;
    logic              rp_add;
    logic              rp_dirty;
    logic              rp_up;
    logic [2:0]        rp_ramp;
    logic              rp_period_on;
    logic [SLOT_W-1:0] rp_slot;
    logic [SLOT_W-1:0] rp_visit;
    logic              rp_acted;
    logic [15:0]       rp_time;

    always_ff @(posedge clk) begin
        rp_slot_word <= !rst && cf_slot_word;
        rp_add       <= !rst && cf_add;
        rp_dirty     <= !rst && cf_dirty;
        rp_up        <= cf_up_reg;
        rp_ramp      <= cf_ramp_reg;
        rp_period_on <= (ramp_period != 32'd0);
        rp_slot      <= cf_slot_reg;
        rp_visit     <= walk_index;
        rp_acted     <= act_e && (visit_e_slot == walk_index) || act_o && (wk1_odd_slot == walk_index);
        rp_time      <= ramp_time;
    end

    logic [2:0]        ramp_code [N_SLOTS];
    logic              ramp_armed [N_SLOTS];
    logic              ramp_hold [N_SLOTS];
    logic [15:0]       ramp_stamp [N_SLOTS];
    logic              ramping [N_SLOTS];
    logic [2:0]        ramp_stage [N_SLOTS];
    logic [1:2]        start_valid;
    logic [SLOT_W-1:0] start_slot [1:2];

    function automatic logic [2:0] due_stage(input logic [15:0] diff, input logic [2:0] ramp,
                                             input logic stopped);
        logic [15:0] steps;
        steps = diff >> (ramp - 3'd1);
        return (stopped || ramp == 3'd0 || steps >= 16'd4) ? 3'd4 : steps[2:0];
    endfunction

    logic       start_now;
    logic       visit_young;
    logic       visit_now;
    logic [2:0] visit_due;

    always_comb begin
        start_now   = rp_dirty && ramp_armed[rp_slot] && !ramp_hold[rp_slot];
        visit_young = start_valid[1] && start_slot[1] == rp_visit ||
                      start_valid[2] && start_slot[2] == rp_visit;
        visit_now   = ramping[rp_visit] && (!visit_young || rp_acted);
        visit_due   = due_stage(rp_time - ramp_stamp[rp_visit], ramp_code[rp_visit], ramp_period == 32'd0);
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            for (int s = 0; s < N_SLOTS; s++) begin
                ramp_code[s]  <= '0;
                ramp_armed[s] <= 1'b0;
                ramp_hold[s]  <= 1'b0;
                ramp_stamp[s] <= '0;
                ramping[s]    <= 1'b0;
                ramp_stage[s] <= 3'd4;
            end
            start_valid <= '0;
        end else begin
            // Visit
            if (visit_now) begin
                ramp_stage[rp_visit] <= visit_due;
                ramping[rp_visit]    <= (visit_due != 3'd4);
            end

            // Word
            if (rp_add) begin
                ramp_code[rp_slot]  <= rp_ramp;
                ramp_armed[rp_slot] <= (rp_ramp != 3'd0) && rp_period_on;
                ramp_hold[rp_slot]  <= 1'b0;
                ramping[rp_slot]    <= 1'b0;
                ramp_stage[rp_slot] <= ((rp_ramp != 3'd0) && rp_period_on) ? 3'd0 : 3'd4;
            end else if (rp_slot_word && !rp_up) begin
                ramp_hold[rp_slot] <= 1'b1;
            end
            if (start_now) begin
                ramp_armed[rp_slot] <= 1'b0;
                ramp_stamp[rp_slot] <= rp_time;
                ramping[rp_slot]    <= 1'b1;
            end
            start_valid <= {start_now, start_valid[1]};
        end
        start_slot[1] <= rp_slot;
        start_slot[2] <= start_slot[1];
    end

    // Stage map, one slot per clock in turn: the reference of time t stands
    // after edge t + 2 and the map after edge t + 4
    logic [SLOT_W-1:0] stage_turn;
    logic [SLOT_W-1:0] stage_turn_d [1:2];
    logic [2:0]        stage_ref_d [1:2];
    logic [1:2]        stage_valid;

    always_ff @(posedge clk) begin
        stage_turn      <= rst ? '0 : stage_turn + 1'b1;
        stage_valid     <= rst ? '0 : {1'b1, stage_valid[1]};
        stage_turn_d[1] <= stage_turn;
        stage_turn_d[2] <= stage_turn_d[1];
        stage_ref_d[1]  <= ramp_stage[stage_turn];
        stage_ref_d[2]  <= stage_ref_d[1];
    end

    stage_follows_ramp: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stage_valid[2] |-> stage_map[stage_turn_d[2]] == stage_ref_d[2]);

    // State of each window read, of the time of its lane
    logic [SLOT_W-1:0]  window_slot_d [1:2];
    logic [CNT_W-1:0]   window_count_d [1:2];
    logic [LIM_W-1:0]   window_limit_d [1:2][2];
    logic [4:0]         window_flags_d [3:4];
    logic [2*LIM_W+4:0] window_state_d [3:4];
    logic [2:0]         window_stage;

    assign window_stage = ramp_stage[window_slot_d[2]];

    always_ff @(posedge clk) begin
        window_slot_d[1]     <= so_slot;
        window_slot_d[2]     <= window_slot_d[1];
        window_count_d[1]    <= count_now(so_slot);
        window_count_d[2]    <= window_count_d[1];
        window_limit_d[1][0] <= limit_now(so_slot, 1'b0);
        window_limit_d[1][1] <= limit_now(so_slot, 1'b1);
        window_limit_d[2]    <= window_limit_d[1];
        window_flags_d[3]    <= {ramping[window_slot_d[2]], ramp_armed[window_slot_d[2]],
                                 ramp_code[window_slot_d[2]]};
        window_flags_d[4]    <= window_flags_d[3];
        window_state_d[3]    <= {effective(window_limit_d[2][0], window_stage),
                                 effective(window_limit_d[2][1], window_stage), window_stage,
                                 full_of(window_count_d[2], window_limit_d[2][0], window_stage),
                                 full_of(window_count_d[2], window_limit_d[2][1], window_stage)};
        window_state_d[4]    <= window_state_d[3];
    end

    window_ramp_is_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        win_rd_done |-> {win_ramping, win_armed, win_ramp} == window_flags_d[4]);

    window_state_is_reference: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        win_rd_done |-> {win_limit0, win_limit1, win_stage, win_full0, win_full1} == window_state_d[4]);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    three_ports_one_slot: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        &upd_valid && upd_slot[0 +: SLOT_W] == upd_slot[SLOT_W +: SLOT_W] &&
        upd_slot[SLOT_W +: SLOT_W] == upd_slot[2*SLOT_W +: SLOT_W]);

    clear_among_updates: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        cf_add && cf_clear_reg && upd_valid[0] && upd_slot[0 +: SLOT_W] == cf_slot_reg);

    walker_writes: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_e_done || walk_o_done);

    middle_stage: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        stage_valid[2] && stage_ref_d[2] != 3'd0 && stage_ref_d[2] != 3'd4);

endmodule
