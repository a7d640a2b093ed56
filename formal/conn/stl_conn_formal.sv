// ============================================================================
// stl_conn_formal.sv : proof harness of the live count store, 4 slots
// ============================================================================
`include "stl_defs.vh"

module stl_conn_formal (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       inc_valid,
    input  wire [1:0]                 inc_slot,
    input  wire                       dec_valid,
    input  wire [1:0]                 dec_slot,
    input  wire                       scan_valid,
    input  wire [1:0]                 scan_slot,
    input  wire                       cfg_valid,
    input  wire [`STL_CFG_KIND_W-1:0] cfg_kind,
    input  wire                       cfg_copy,
    input  wire [1:0]                 cfg_slot,
    input  wire [1:0]                 cfg_admin,
    input  wire                       cfg_reset,
    input  wire                       cfg_clear,
    input  wire [2:0]                 cfg_ramp,
    input  wire [2:0]                 cfg_limit_free,
    input  wire [1:0]                 cfg_limit_pick,
    input  wire [1:0]                 period_free,
    input  wire                       win_rd_valid,
    input  wire [1:0]                 win_rd_slot,
    input  wire [1:0]                 watch_free
);

    localparam SLOT_W  = 2;
    localparam N_SLOTS = 4;
    localparam CNT_W   = 3;
    localparam LIM_W   = 3;
    localparam FIELD_W = `STL_CONN_LIM_W;

    // ------------------------------------------------------------------------
    // Reset at the first clock
    // ------------------------------------------------------------------------
    reg started = 1'b0;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    always @(*) begin
        if (!started) begin
            assume (rst);
        end
    end

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire                    conn_init_done;
    wire [15:0]             ramp_time;
    wire [N_SLOTS-1:0]      full_map0;
    wire [N_SLOTS-1:0]      full_map1;
    wire [3:0]              full_chg_valid;
    wire [4*SLOT_W-1:0]     full_chg_slot;
    wire [3:0]              full_chg_old0;
    wire [3:0]              full_chg_old1;
    wire                    win_rd_done;
    wire [31:0]             ramp_period;
    wire [CNT_W-1:0]        win_count;
    wire [LIM_W-1:0]        win_limit0;
    wire [LIM_W-1:0]        win_limit1;
    wire [2:0]              win_stage;
    wire                    win_ramping;
    wire                    win_armed;
    wire [2:0]              win_ramp;
    wire                    win_full0;
    wire                    win_full1;

    reg  [1:0]              watch;
    reg  [2:0]              ref_limit [0:N_SLOTS-1][0:1];
    reg                 word_valid;
    reg                 word_dirty;
    reg                 word_add;
    reg                 word_clear;
    reg                 word_copy;
    reg [1:0]           word_slot;
    reg [2:0]           word_limit;
    reg [2:0]           word_ramp;
    reg                 word_up;
    reg  [LIM_W-1:0]        cfg_limit;
    wire [FIELD_W-1:0]      cfg_field = {{(FIELD_W - LIM_W){1'b0}}, cfg_limit};
    wire [`STL_CFG_DATA_W-1:0] cfg_data;

    // A word other than MEMBER_ADD carries a limit one of the slot's copies
    // holds at the word's time, as the engine's words do (the same copy's,
    // or the other's at the fold)
    reg [2:0] held_limit0;
    reg [2:0] held_limit1;

    always @(*) begin
        held_limit0 = ref_limit[cfg_slot][0];
        held_limit1 = ref_limit[cfg_slot][1];
        if (word_valid && (word_slot == cfg_slot)) begin
            if (word_copy) begin
                held_limit1 = word_limit;
            end else begin
                held_limit0 = word_limit;
            end
        end
        case (cfg_limit_pick)
            2'd0:    cfg_limit = cfg_copy ? held_limit1 : held_limit0;
            2'd1:    cfg_limit = cfg_copy ? held_limit0 : held_limit1;
            default: cfg_limit = cfg_limit_free;
        endcase
    end

    assign cfg_data = {{(`STL_CFG_DATA_W - 40){1'b0}}, cfg_clear, cfg_ramp, cfg_field, 1'b1,
                       cfg_reset, 8'd0, 8'd0, cfg_admin};

    stl_conn #(
        .SLOT_W (SLOT_W),
        .POOL_W (1),
        .CNT_W  (CNT_W),
        .LIM_W  (LIM_W)
    ) u_conn (
        .clk            (clk),
        .rst            (rst),
        .conn_init_done (conn_init_done),
        .cfg_valid      (cfg_valid),
        .cfg_kind       (cfg_kind),
        .cfg_copy       (cfg_copy),
        .cfg_addr       ({14'd0, cfg_slot}),
        .cfg_data       (cfg_data),
        .ramp_period    (ramp_period),
        .ramp_restart   (1'b0),
        .ramp_time      (ramp_time),
        .inc_valid      (inc_valid),
        .inc_slot       (inc_slot),
        .dec_valid      (dec_valid),
        .dec_slot       (dec_slot),
        .scan_valid     (scan_valid),
        .scan_slot      (scan_slot),
        .full_map0      (full_map0),
        .full_map1      (full_map1),
        .full_chg_valid (full_chg_valid),
        .full_chg_slot  (full_chg_slot),
        .full_chg_old0  (full_chg_old0),
        .full_chg_old1  (full_chg_old1),
        .win_rd_valid   (win_rd_valid),
        .win_rd_slot    (win_rd_slot),
        .win_rd_done    (win_rd_done),
        .win_count      (win_count),
        .win_limit0     (win_limit0),
        .win_limit1     (win_limit1),
        .win_stage      (win_stage),
        .win_ramping    (win_ramping),
        .win_armed      (win_armed),
        .win_ramp       (win_ramp),
        .win_full0      (win_full0),
        .win_full1      (win_full1)
    );

    // ------------------------------------------------------------------------
    // Environment
    // ------------------------------------------------------------------------
    // Nothing arrives before the sweep ends. MEMBER_ADD words come at least
    // three clocks apart, and one window read of the watched slot is open at
    // a time. RAMP_PERIOD stays below 4 to keep the ramp time short and no
    // restart comes. Without STL_CONN_RAMP no dirty word comes, so no ramp
    // starts, and the period is free in every clock, since only its being
    // zero or not reaches the counts. With it, the period is chosen in reset
    // and held, so the ramp time has a plain reference, and dirty words come
    // on any slot in any clock but the one after a MEMBER_ADD word of that
    // slot. The walker would take the ramp code of such a start from a row
    // read ahead of the add, and the command engine puts a whole command
    // between the two.
    reg       win_open;
    reg [1:0] since_add;
    reg [1:0] add_slot;
    reg [1:0] period;

    always @(posedge clk) begin
        if (rst) begin
            period <= period_free;
        end
    end

`ifdef STL_CONN_RAMP
    assign ramp_period = {30'd0, rst ? period_free : period};
`else
    assign ramp_period = {30'd0, period_free};
`endif

    wire cfg_slot_word = cfg_valid && (cfg_kind == `STL_CFG_SLOT);
    wire cfg_add       = cfg_slot_word && cfg_reset;
`ifdef STL_CONN_RAMP
    wire cfg_dirty     = cfg_valid && (cfg_kind == `STL_CFG_DIRTY);
`else
    wire cfg_dirty     = 1'b0;
`endif

    always @(*) begin
        if (!conn_init_done) begin
            assume (!inc_valid && !dec_valid && !scan_valid && !cfg_valid && !win_rd_valid);
        end
`ifdef STL_CONN_RAMP
        assume (!cfg_dirty || (since_add != 2'd0) || (cfg_slot != add_slot));
`else
        assume (!cfg_valid || (cfg_kind != `STL_CFG_DIRTY));
`endif
        assume (!cfg_slot_word || cfg_reset || !cfg_limit_pick[1]);
        assume (!cfg_add || (cfg_admin == `STL_ADMIN_UP));
        assume (!cfg_add || (since_add == 2'd3));
        assume (!win_rd_valid || !win_open && (win_rd_slot == watch));
    end

    always @(posedge clk) begin
        if (rst) begin
            win_open  <= 1'b0;
            since_add <= 2'd3;
        end else begin
            if (win_rd_valid) begin
                win_open <= 1'b1;
            end else if (win_rd_done) begin
                win_open <= 1'b0;
            end
            since_add <= cfg_add ? 2'd0 : (since_add == 2'd3) ? 2'd3 : since_add + 2'd1;
            if (cfg_add) begin
                add_slot <= cfg_slot;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Reference of the watched slot, state of time X - 1 after edge X
    // ------------------------------------------------------------------------
    // The watched slot is chosen in reset and held. A configuration word on
    // the bus in the clock before edge t has time t, the updates and the
    // walker visit in the clock after it have time t too. Updates of one
    // time apply together, and a clear of that time follows them. The visit
    // acts on the ramp state before the word of its own time, and an add of
    // that time overrides it. The walker reads a pair two clocks ahead of
    // its visits, so a visit that comes one or two clocks after the start of
    // a ramp may wait for the next round, which 6.11 allows. The harness
    // takes the unit's choice there and no other.
    always @(posedge clk) begin
        if (rst) begin
            watch <= watch_free;
        end
    end

    always @(posedge clk) begin
        word_valid <= !rst && cfg_slot_word;
        word_dirty <= !rst && cfg_dirty;
        word_add   <= cfg_add;
        word_clear <= cfg_clear;
        word_copy  <= cfg_copy;
        word_slot  <= cfg_slot;
        word_limit <= cfg_limit[2:0];
        word_ramp  <= cfg_ramp;
        word_up    <= (cfg_admin == `STL_ADMIN_UP);
    end

    wire word_here  = word_valid && (word_slot == watch);
    wire dirty_here = word_dirty && (word_slot == watch);

    // Ramp time, zero after reset and one unit every period clocks from the
    // clock after reset
    reg [15:0] ref_time;
    reg [1:0]  ref_phase;
    reg        ref_begun;

    always @(posedge clk) begin
        if (rst) begin
            ref_time  <= 16'd0;
            ref_phase <= 2'd0;
            ref_begun <= 1'b0;
        end else begin
            ref_begun <= 1'b1;
            if (ref_begun && (period != 2'd0)) begin
                if (ref_phase == period - 2'd1) begin
                    ref_phase <= 2'd0;
                    ref_time  <= ref_time + 16'd1;
                end else begin
                    ref_phase <= ref_phase + 2'd1;
                end
            end
        end
    end

    // Walker visits of the watched slot
    reg [1:0] walk_index;

    always @(posedge clk) begin
        walk_index <= rst ? 2'd0 : walk_index + 2'd1;
    end

    reg  [CNT_W-1:0] ref_count;
    reg  [2:0]       ref_stage;
    reg  [2:0]       ref_ramp;
    reg              ref_armed;
    reg              ref_hold;
    reg  [15:0]      ref_stamp;
    reg              ref_ramping;
    reg  [1:0]       ref_age;
    integer          s;

    wire        walker_acts = u_conn.act_e && (u_conn.visit_e_slot == watch) ||
                              u_conn.act_o && (u_conn.wk1_odd_slot == watch);
    wire        visit       = ref_ramping && (walk_index == watch) && ((ref_age == 2'd3) || walker_acts);
    wire [15:0] ramp_diff   = ref_time - ref_stamp;
    wire [15:0] ramp_step   = ramp_diff >> (ref_ramp - 3'd1);
    wire [2:0]  due         = ((ramp_period == 32'd0) || (ref_ramp == 3'd0) || (ramp_step >= 16'd4)) ? 3'd4 :
                              ramp_step[2:0];
    wire        armed_now   = (word_ramp != 3'd0) && (ramp_period != 32'd0);

    wire [CNT_W-1:0] count_next = (word_here && word_add && word_clear) ? {CNT_W{1'b0}} :
                                  ref_count +
                                  {{(CNT_W - 1){1'b0}}, inc_valid && (inc_slot == watch)} -
                                  {{(CNT_W - 1){1'b0}}, dec_valid && (dec_slot == watch)} -
                                  {{(CNT_W - 1){1'b0}}, scan_valid && (scan_slot == watch)};

    always @(posedge clk) begin
        if (rst) begin
            for (s = 0; s < N_SLOTS; s = s + 1) begin
                ref_limit[s][0] <= 3'd0;
                ref_limit[s][1] <= 3'd0;
            end
            ref_count   <= {CNT_W{1'b0}};
            ref_stage   <= 3'd4;
            ref_ramp    <= 3'd0;
            ref_armed   <= 1'b0;
            ref_hold    <= 1'b0;
            ref_stamp   <= 16'd0;
            ref_ramping <= 1'b0;
            ref_age     <= 2'd3;
        end else begin
            ref_count <= count_next;
            ref_age   <= (ref_age == 2'd3) ? 2'd3 : ref_age + 2'd1;
            if (word_valid) begin
                ref_limit[word_slot][word_copy] <= word_limit;
            end

            // Visit
            if (visit) begin
                ref_stage   <= due;
                ref_ramping <= (due != 3'd4);
            end

            // Word
            if (word_here && word_add) begin
                ref_stage   <= armed_now ? 3'd0 : 3'd4;
                ref_ramp    <= word_ramp;
                ref_armed   <= armed_now;
                ref_hold    <= 1'b0;
                ref_ramping <= 1'b0;
            end else if (word_here && !word_up) begin
                ref_hold <= 1'b1;
            end
            if (dirty_here && ref_armed && !ref_hold) begin
                ref_armed   <= 1'b0;
                ref_stamp   <= ref_time;
                ref_ramping <= 1'b1;
                ref_age     <= 2'd1;
            end
        end
    end

    function automatic [LIM_W-1:0] effective;
        input [2:0] limit;
        input [2:0] stage;
        reg   [2:0] scaled;
        begin
            scaled    = limit >> (3'd4 - stage);
            effective = (limit == 3'd0) ? 3'd0 : (scaled == 3'd0) ? 3'd1 : scaled;
        end
    endfunction

    // Delayed to the state of time X - 4 after edge X
    reg [CNT_W-1:0] count_d [1:3];
    reg [2:0]       limit0_d [1:3];
    reg [2:0]       limit1_d [1:3];
    reg [2:0]       stage_d [1:3];
    reg [2:0]       ramp_d [1:3];
    reg [1:0]       flags_d [1:3];
    reg [3:0]       added_d;
    reg [2:0]       quiet;
    integer         d;

    always @(posedge clk) begin
        count_d[1]  <= ref_count;
        limit0_d[1] <= ref_limit[watch][0];
        limit1_d[1] <= ref_limit[watch][1];
        stage_d[1]  <= ref_stage;
        ramp_d[1]   <= ref_ramp;
        flags_d[1]  <= {ref_ramping, ref_armed};
        for (d = 2; d <= 3; d = d + 1) begin
            count_d[d]  <= count_d[d-1];
            limit0_d[d] <= limit0_d[d-1];
            limit1_d[d] <= limit1_d[d-1];
            stage_d[d]  <= stage_d[d-1];
            ramp_d[d]   <= ramp_d[d-1];
            flags_d[d]  <= flags_d[d-1];
        end
        added_d <= {added_d[2:0], word_here && word_add};
        quiet   <= rst ? 3'd0 : (quiet == 3'd5) ? 3'd5 : quiet + 3'd1;
    end

    wire [LIM_W-1:0] expect_limit0 = effective(limit0_d[3], stage_d[3]);
    wire [LIM_W-1:0] expect_limit1 = effective(limit1_d[3], stage_d[3]);
    wire             expect_full0  = (expect_limit0 != 0) && (count_d[3] >= expect_limit0);
    wire             expect_full1  = (expect_limit1 != 0) && (count_d[3] >= expect_limit1);

    // ------------------------------------------------------------------------
    // Lane operations on the watched slot, seen inside the unit
    // ------------------------------------------------------------------------
    // Lanes 0 to 2 take the ports, lane 3 the configuration stage and the
    // window, lanes 4 and 5 the walker's even and odd visits. The count an
    // operation of time t computes is the reference count of that time,
    // three clocks later.
    wire [5:0] op_here = {u_conn.act_o && (u_conn.wk1_odd_slot == watch),
                          u_conn.act_e && (u_conn.visit_e_slot == watch),
                          u_conn.so_valid && (u_conn.so_slot == watch),
                          scan_valid && (scan_slot == watch),
                          dec_valid && (dec_slot == watch),
                          inc_valid && (inc_slot == watch)};
    reg  [5:0] op_d [1:3];
    reg  [CNT_W-1:0] op_count_d [1:3];

    always @(posedge clk) begin
        op_d[1]       <= rst ? 6'd0 : op_here;
        op_d[2]       <= rst ? 6'd0 : op_d[1];
        op_d[3]       <= rst ? 6'd0 : op_d[2];
        op_count_d[1] <= count_next;
        op_count_d[2] <= op_count_d[1];
        op_count_d[3] <= op_count_d[2];
    end

    wire [6*CNT_W-1:0] lane_count = {u_conn.u_pair.walk_o_count, u_conn.u_pair.walk_e_count,
                                     u_conn.so_count, u_conn.lane_done_count};

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    // The full bits of a MEMBER_ADD's slot may land one edge late, when the
    // recompute waits for an odd clock.
    wire checking = started && !rst && (quiet == 3'd5);

    always @(posedge clk) begin
        if (started && !rst) begin
            if (op_d[3][0]) increment_lane_count: assert (lane_count[0*CNT_W +: CNT_W] == op_count_d[3]);
            if (op_d[3][1]) decrement_lane_count: assert (lane_count[1*CNT_W +: CNT_W] == op_count_d[3]);
            if (op_d[3][2]) scan_lane_count: assert (lane_count[2*CNT_W +: CNT_W] == op_count_d[3]);
            if (op_d[3][3]) shared_lane_count: assert (lane_count[3*CNT_W +: CNT_W] == op_count_d[3]);
`ifdef STL_CONN_RAMP
            if (op_d[3][4]) even_walker_count: assert (lane_count[4*CNT_W +: CNT_W] == op_count_d[3]);
            if (op_d[3][5]) odd_walker_count: assert (lane_count[5*CNT_W +: CNT_W] == op_count_d[3]);
`endif
        end
`ifdef STL_CONN_RAMP
        if (checking) begin
            stage_follows_ramp: assert (u_conn.u_maps.stage_map[watch] == stage_d[3]);
        end
`endif
        if (checking && !added_d[3]) begin
            full0_follows_count: assert (full_map0[watch] == expect_full0);
            full1_follows_count: assert (full_map1[watch] == expect_full1);
        end
        if (checking && win_rd_done) begin
            window_count: assert (win_count == count_d[3]);
            window_limits: assert ((win_limit0 == expect_limit0) && (win_limit1 == expect_limit1));
            window_stage: assert (win_stage == stage_d[3]);
            window_full: assert ((win_full0 == expect_full0) && (win_full1 == expect_full1));
`ifdef STL_CONN_RAMP
            window_ramp: assert ((win_ramping == flags_d[3][1]) && (win_armed == flags_d[3][0]) &&
                                 (win_ramp == ramp_d[3]));
`endif
        end
    end

    // Witnesses: one slot on three ports in one clock and in nearby clocks,
    // and a ramp that the walker steps and ends
    reg [1:0] last_inc_slot;
    reg       last_inc;

    always @(posedge clk) begin
        last_inc      <= !rst && inc_valid;
        last_inc_slot <= inc_slot;
    end

    always @(posedge clk) begin
        if (checking) begin
            three_ports_one_slot: cover (inc_valid && dec_valid && scan_valid &&
                                         (inc_slot == watch) && (dec_slot == watch) && (scan_slot == watch));
            nearby_same_slot: cover (last_inc && dec_valid && (last_inc_slot == watch) && (dec_slot == watch));
            window_after_updates: cover (win_rd_done && (win_count == 3'd3));
            full_after_updates: cover (full_map0[watch] && !added_d[3] && (count_d[3] == 3'd2));
            window_sees_ramp: cover (win_rd_done && win_ramping);
            middle_stage: cover ((u_conn.u_maps.stage_map[watch] != 3'd0) &&
                                 (u_conn.u_maps.stage_map[watch] != 3'd4));
            ramp_ended: cover (u_conn.wv3_valid_reg && (u_conn.wv3_slot_reg == watch) &&
                               (u_conn.wv3_stage_reg == 3'd4));
            walker_clears_full: cover (u_conn.walk_done && (u_conn.walk_slot == watch) &&
                                       !u_conn.walk_full0 && full_map0[watch]);
        end
    end

endmodule
