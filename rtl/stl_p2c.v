// ============================================================================
// stl_p2c.v : seeded candidate sampler and comparator
// ============================================================================
`include "stl_defs.vh"

module stl_p2c #(
    parameter HAS_TREE   = `STL_DEF_HAS_TREE,
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    parameter SLOT_W     = `STL_DEF_SLOT_W,
    parameter POOL_W     = `STL_DEF_POOL_W
) (
    input  wire                                clk,
    input  wire                                rst,

    input  wire                                in_valid,
    input  wire [`STL_CTX_W-1:0]               in_ctx,
    input  wire                                in_need_sel,
    input  wire [3:0]                          pend_shift,

    output wire [`STL_BANKS-1:0]               list_rd_en,
    output wire                                list_rd_copy,
    output wire [`STL_BANKS*(SLOT_W-3)-1:0]    list_rd_row,
    input  wire [`STL_BANKS*(SLOT_W-3)-1:0]    list_rd_data,
    output wire [`STL_BANKS-1:0]               state_rd_en,
    output wire                                state_rd_copy,
    output wire [`STL_BANKS*(SLOT_W-3)-1:0]    state_rd_row,
    input  wire [`STL_BANKS*`STL_LOAD_W-1:0]   state_rd_load,
    input  wire [`STL_BANKS*`STL_LOAD_W-1:0]   state_rd_ecn,
    input  wire [`STL_BANKS*`STL_PEND_W-1:0]   state_rd_pend,
    input  wire [`STL_BANKS*`STL_WEIGHT_W-1:0] state_rd_weight,

    input  wire [(1<<SLOT_W)-1:0]              up_map0,
    input  wire [(1<<SLOT_W)-1:0]              up_map1,
    input  wire [(1<<SLOT_W)-1:0]              stale_map,
    input  wire [(1<<SLOT_W)-1:0]              full_map0,
    input  wire [(1<<SLOT_W)-1:0]              full_map1,
    input  wire [3:0]                          full_chg_valid,
    input  wire [4*SLOT_W-1:0]                 full_chg_slot,
    input  wire [3:0]                          full_chg_old0,
    input  wire [3:0]                          full_chg_old1,

    output wire [POOL_W-1:0]                   root_pool,
    input  wire [`STL_NODE_W-1:0]              root_value,

    output wire                                out_valid,
    output wire [`STL_VIEW_COPIES-1:0]         out_valid_copy,
    output wire [`STL_CTX_W-1:0]               out_ctx,
    output wire                                out_need_sel,
    output reg  [2:0]                          out_sel_status,
    output reg  [SLOT_W-1:0]                   out_sel_slot
);

    localparam BANKS    = `STL_BANKS;
    localparam ROW_W    = SLOT_W - `STL_BANK_W;
    localparam CTX_W    = `STL_CTX_W;
    localparam LOAD_W   = `STL_LOAD_W;
    localparam PEND_W   = `STL_PEND_W;
    localparam WEIGHT_W = `STL_WEIGHT_W;
    localparam LEN_W    = `STL_LEN_W;
    localparam CLASS_W  = `STL_CLASS_W;
    localparam SLOT_F   = `STL_SLOT_MAX_W;
    localparam SEED_W   = 16;
    localparam STAGES   = 8;
    localparam VALUE_W  = 1 + CLASS_W + LOAD_W + SLOT_F;
    localparam PAIRS    = BANKS * (BANKS - 1) / 2;

    // ------------------------------------------------------------------------
    // Stage valid, context and enables
    // ------------------------------------------------------------------------
    // Lookups that need no selection ride along with their context, and the
    // datapath registers of their stages hold.
    wire sample_start = in_valid && in_need_sel;

    reg  [STAGES:1]   stage_valid;
    reg  [STAGES:1]   stage_need;
    reg  [CTX_W-1:0]  stage_ctx [1:STAGES];
    wire [STAGES-1:0] run;

    assign run[0] = sample_start;

    genvar s;
    generate
        for (s = 1; s <= STAGES; s = s + 1) begin : g_stage
            wire              prev_valid = (s == 1) ? in_valid    : stage_valid[s-1];
            wire              prev_need  = (s == 1) ? in_need_sel : stage_need[s-1];
            wire [CTX_W-1:0]  prev_ctx   = (s == 1) ? in_ctx : stage_ctx[s-1];

            always @(posedge clk) begin
                if (rst) begin
                    stage_valid[s] <= 1'b0;
                    stage_need[s]  <= 1'b0;
                end else begin
                    stage_valid[s] <= prev_valid;
                    stage_need[s]  <= prev_valid && prev_need;
                end
            end

            always @(posedge clk) begin
                if (prev_valid) begin
                    stage_ctx[s] <= prev_ctx;
                end
            end

            if (s < STAGES) begin : g_run
                assign run[s] = stage_valid[s] && stage_need[s];
            end
        end
    endgenerate

    // Context fields by stage (0 is the input)
    wire [`STL_EPOCH_W-1:0] epoch1    = stage_ctx[1][`STL_CTX_EPOCH];
    wire [`STL_EPOCH_W-1:0] epoch2    = stage_ctx[2][`STL_CTX_EPOCH];
    wire [`STL_EPOCH_W-1:0] epoch3    = stage_ctx[3][`STL_CTX_EPOCH];
    wire [`STL_EPOCH_W-1:0] epoch5    = stage_ctx[5][`STL_CTX_EPOCH];
    wire [SLOT_F-1:0]       base1     = stage_ctx[1][`STL_CTX_BASE];
    wire [SLOT_F-1:0]       base3     = stage_ctx[3][`STL_CTX_BASE];
    wire [SLOT_F-1:0]       base5     = stage_ctx[5][`STL_CTX_BASE];
    wire [3:0]              size3     = stage_ctx[3][`STL_CTX_SIZE_LOG];
    wire [3:0]              size5     = stage_ctx[5][`STL_CTX_SIZE_LOG];
    wire [`STL_FP_W-1:0]    fp0       = in_ctx[`STL_CTX_FP];
    wire [`STL_FP_W-1:0]    fp3       = stage_ctx[3][`STL_CTX_FP];
    wire [`STL_FTICK_W-1:0] ftick0    = in_ctx[`STL_CTX_FTICK];
    wire [`STL_GAP_W-1:0]   gap0      = in_ctx[`STL_CTX_GAP];
    wire [BANKS*LEN_W-1:0]  lens0     = in_ctx[`STL_CTX_LENS];
    wire [BANKS*LEN_W-1:0]  lens1     = stage_ctx[1][`STL_CTX_LENS];
    wire [1:0]              dsel0     = in_ctx[`STL_CTX_DSEL];
    wire                    policy0   = in_ctx[`STL_CTX_POLICY];
    wire                    policy7   = stage_ctx[7][`STL_CTX_POLICY];
    wire                    weighted4 = stage_ctx[4][`STL_CTX_WEIGHTED];
    wire                    depth_on3 = stage_ctx[3][`STL_CTX_KEY_DEPTH];
    wire                    ecn_on3   = stage_ctx[3][`STL_CTX_KEY_ECN];
    wire [3:0]              gain4     = stage_ctx[4][`STL_CTX_GAIN];
    wire [12:0]             upcnt7    = stage_ctx[7][`STL_CTX_UPCNT];
    wire [`STL_POOL_MAX_W-1:0] pool4  = stage_ctx[4][`STL_CTX_POOL];

    // Field bits that some builds leave unread
    wire unused_fields = ^{epoch1, epoch2, epoch3, epoch5, base1, base3, base5, size5, fp3, pool4};

    // ------------------------------------------------------------------------
    // Stage 1: draw the candidate banks
    // ------------------------------------------------------------------------
    // Each hex digit of an order names a bank, first position leftmost
    function [31:0] bank_order;
        input [4:0] row;
        begin
            case (row)
                5'd0:  bank_order = 32'h01234567;
                5'd1:  bank_order = 32'h20134567;
                5'd2:  bank_order = 32'h03456712;
                5'd3:  bank_order = 32'h40123567;
                5'd4:  bank_order = 32'h05671234;
                5'd5:  bank_order = 32'h60123457;
                5'd6:  bank_order = 32'h07123456;
                5'd7:  bank_order = 32'h21345670;
                5'd8:  bank_order = 32'h13456702;
                5'd9:  bank_order = 32'h41235670;
                5'd10: bank_order = 32'h15670234;
                5'd11: bank_order = 32'h61234570;
                5'd12: bank_order = 32'h17023456;
                5'd13: bank_order = 32'h32456701;
                5'd14: bank_order = 32'h24567013;
                5'd15: bank_order = 32'h52346701;
                5'd16: bank_order = 32'h26701345;
                5'd17: bank_order = 32'h72345601;
                5'd18: bank_order = 32'h34567012;
                5'd19: bank_order = 32'h53467012;
                5'd20: bank_order = 32'h36701245;
                5'd21: bank_order = 32'h73456012;
                5'd22: bank_order = 32'h45670123;
                5'd23: bank_order = 32'h64570123;
                5'd24: bank_order = 32'h47012356;
                5'd25: bank_order = 32'h65701234;
                5'd26: bank_order = 32'h57012346;
                5'd27: bank_order = 32'h76012345;
                5'd28: bank_order = 32'h16702345;
                5'd29: bank_order = 32'h34567012;
                5'd30: bank_order = 32'h52346701;
                default: bank_order = 32'h70123456;
            endcase
        end
    endfunction

    // A pool in flowlet mode draws from the fingerprint mixed with the
    // flowlet tick. The ring offset keeps the plain fingerprint.
    wire                     flowlet0    = (gap0 != {`STL_GAP_W{1'b0}});
    wire [`STL_FP_W-1:0]     flowlet_mix = {ftick0[4:0], ftick0[15:5], ftick0, ftick0, ftick0};
    wire [`STL_FP_W-1:0]     seed0       = flowlet0 ? fp0 ^ flowlet_mix : fp0;

    wire [31:0]              draw_order  = bank_order(seed0[63:59]);
    wire [4:0]               draw_limit  = 5'd2 << dsel0;
    wire                     draw_p2c    = policy0 == `STL_POLICY_P2C;
    wire [2*`STL_FP_W-1:0]   seed_twice  = {seed0, seed0};
    reg  [BANKS-1:0]         draw_candidate;
    reg  [BANKS*SEED_W-1:0]  draw_seed;

    // Candidate i is seeded by bits 15:0 of the seed rotated right by 8i
    always @(*) begin : p_draw
        reg [3:0] drawn;
        reg [2:0] bank;
        integer   q;

        draw_candidate = {BANKS{1'b0}};
        draw_seed = {BANKS*SEED_W{1'b0}};
        drawn     = 4'd0;
        for (q = 0; q < BANKS; q = q + 1) begin
            bank = draw_order[30-4*q -: 3];
            if (lens0[bank*LEN_W +: LEN_W] != {LEN_W{1'b0}}) begin
                if (draw_p2c && {1'b0, drawn} < draw_limit) begin
                    draw_candidate[bank]                  = 1'b1;
                    draw_seed[bank*SEED_W +: SEED_W] = seed_twice[drawn[2:0]*8 +: SEED_W];
                end
                drawn = drawn + 4'd1;
            end
        end
    end

    reg [BANKS-1:0]        candidate1_reg;
    reg [BANKS*SEED_W-1:0] seed1_reg;

    always @(posedge clk) begin
        if (run[0]) begin
            candidate1_reg <= draw_candidate;
            seed1_reg <= draw_seed;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2: entry index and member list read
    // ------------------------------------------------------------------------
    // The row leaves for the list RAMs straight from the multiplier. The
    // base row enters the multiplier's adder tree as one more addend, so the
    // stage holds one multiply and the RAM address setup.
    wire [ROW_W-1:0]       base_row = base1[SLOT_W-1:`STL_BANK_W];
    wire [BANKS*ROW_W-1:0] list_row;

    reg [BANKS-1:0]        candidate2_reg;
    reg [BANKS-1:0]        candidate3_reg;
    reg [BANKS*ROW_W-1:0]  row3_reg;

    assign list_rd_en   = run[1] ? candidate1_reg : {BANKS{1'b0}};
    assign list_rd_copy = epoch1[0];
    assign list_rd_row  = list_row;

    always @(posedge clk) begin
        if (run[1]) begin
            candidate2_reg <= candidate1_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3: member rows, state read
    // ------------------------------------------------------------------------
    assign state_rd_en   = run[2] ? candidate2_reg : {BANKS{1'b0}};
    assign state_rd_copy = epoch2[0];
    assign state_rd_row  = list_rd_data;

    // Banks that were not read keep the old data of their RAM, which is X
    // after power-up. Their rows and state are zeroed on capture because
    // the all-pairs compare sees every bank.
    reg [BANKS*ROW_W-1:0] row_keep2;

    always @(*) begin : p_row_keep
        integer b;

        for (b = 0; b < BANKS; b = b + 1) begin
            row_keep2[b*ROW_W +: ROW_W] = {ROW_W{candidate2_reg[b]}};
        end
    end

    always @(posedge clk) begin
        if (run[2]) begin
            candidate3_reg <= candidate2_reg;
            row3_reg  <= list_rd_data & row_keep2;
        end
    end

    // ------------------------------------------------------------------------
    // Stages 4 to 6 per bank: class, key, weight
    // ------------------------------------------------------------------------
    wire                     weigh4  = (HAS_WEIGHT != 0) && weighted4;
    reg  [BANKS-1:0]         candidate4_reg;
    reg  [BANKS-1:0]         candidate5_reg;
    reg  [BANKS-1:0]         candidate6_reg;
    reg  [BANKS*ROW_W-1:0]   row4_reg;
    reg  [BANKS*ROW_W-1:0]   row5_reg;
    reg  [BANKS*ROW_W-1:0]   row6_reg;
    reg  [BANKS*CLASS_W-1:0] class4_reg;
    reg  [BANKS*CLASS_W-1:0] class5_reg;
    reg  [BANKS*CLASS_W-1:0] class6_reg;
    wire [BANKS*LOAD_W-1:0]  key6;

    always @(posedge clk) begin
        if (run[3]) begin
            candidate4_reg <= candidate3_reg;
            row4_reg  <= row3_reg;
        end
        if (run[4]) begin
            candidate5_reg  <= candidate4_reg;
            row5_reg   <= row4_reg;
            class5_reg <= class4_reg;
        end
        if (run[5]) begin
            candidate6_reg  <= candidate5_reg;
            row6_reg   <= row5_reg;
            class6_reg <= class5_reg;
        end
    end

    genvar k;
    generate
        for (k = 0; k < BANKS; k = k + 1) begin : g_bank
            // Index and row
            wire [SEED_W+LEN_W:0]   product = seed1_reg[k*SEED_W +: SEED_W] * lens1[k*LEN_W +: LEN_W] +
                                              {{(LEN_W+1-ROW_W){1'b0}}, base_row, {SEED_W{1'b0}}};

            assign list_row[k*ROW_W +: ROW_W] = product[SEED_W +: ROW_W];

            // Class
            wire [SLOT_W-1:0]       slot3 = {row3_reg[k*ROW_W +: ROW_W], k[2:0]};
            wire                    up3    = epoch3[0] ? up_map1[slot3] : up_map0[slot3];
            wire                    full3  = epoch3[0] ? full_map1[slot3] : full_map0[slot3];
            wire [CLASS_W-1:0]      class3 = !up3 || full3     ? `STL_CLASS_OUT   :
                                             stale_map[slot3]  ? `STL_CLASS_STALE :
                                                                 `STL_CLASS_FRESH;

            always @(posedge clk) begin
                if (run[3]) begin
                    class4_reg[k*CLASS_W +: CLASS_W] <= class3;
                end
            end

            // Key and weight
            stl_p2c_key #(
                .HAS_WEIGHT (HAS_WEIGHT)
            ) u_key (
                .clk          (clk),
                .run          (run[5:3]),
                .candidate    (candidate3_reg[k]),
                .state_load   (state_rd_load[k*LOAD_W +: LOAD_W]),
                .state_ecn    (state_rd_ecn[k*LOAD_W +: LOAD_W]),
                .state_pend   (state_rd_pend[k*PEND_W +: PEND_W]),
                .state_weight (state_rd_weight[k*WEIGHT_W +: WEIGHT_W]),
                .key_depth    (depth_on3),
                .key_ecn      (ecn_on3),
                .gain         (gain4),
                .pend_shift   (pend_shift),
                .weigh        (weigh4),
                .key          (key6[k*LOAD_W +: LOAD_W])
            );

            wire unused_bits = ^{product[SEED_W+LEN_W:SEED_W+ROW_W], product[SEED_W-1:0]};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Stage 7: all-pairs compare
    // ------------------------------------------------------------------------
    // Eight candidates are ranked by 28 parallel compares here and the
    // winner is picked in stage 8. A three-level tree would need a ninth
    // stage.
    reg [BANKS*VALUE_W-1:0] value6;
    reg [PAIRS-1:0]         beats_next;
    reg                     fresh_next;

    always @(*) begin : p_rank
        integer b;
        integer other;
        integer pair;

        fresh_next = 1'b0;
        for (b = 0; b < BANKS; b = b + 1) begin
            value6[b*VALUE_W +: VALUE_W] = {!candidate6_reg[b], class6_reg[b*CLASS_W +: CLASS_W],
                                            key6[b*LOAD_W +: LOAD_W],
                                            {(SLOT_F-SLOT_W){1'b0}}, row6_reg[b*ROW_W +: ROW_W],
                                            b[2:0]};
            if (candidate6_reg[b] && class6_reg[b*CLASS_W +: CLASS_W] == `STL_CLASS_FRESH) begin
                fresh_next = 1'b1;
            end
        end
        pair = 0;
        for (b = 0; b < BANKS; b = b + 1) begin
            for (other = b + 1; other < BANKS; other = other + 1) begin
                beats_next[pair] = value6[b*VALUE_W +: VALUE_W] < value6[other*VALUE_W +: VALUE_W];
                pair = pair + 1;
            end
        end
    end

    reg [PAIRS-1:0]       beats7_reg;
    reg                   fresh7_reg;
    reg [BANKS*ROW_W-1:0] row7_reg;

    always @(posedge clk) begin
        if (run[6]) begin
            beats7_reg <= beats_next;
            fresh7_reg <= fresh_next;
            row7_reg   <= row6_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Full-bit writes of the edge before the last
    // ------------------------------------------------------------------------
    // Stages 4 and 6 must judge a lookup on one version of the full maps.
    // Stage 6 puts back the bits written at the two edges since stage 4,
    // from these records and from the ones arriving now.
    reg [3:0]          prior_chg_valid_reg;
    reg [4*SLOT_W-1:0] prior_chg_slot_reg;
    reg [3:0]          prior_chg_old0_reg;
    reg [3:0]          prior_chg_old1_reg;

    always @(posedge clk) begin
        if (rst) begin
            prior_chg_valid_reg <= 4'd0;
        end else begin
            prior_chg_valid_reg <= full_chg_valid;
        end
    end

    always @(posedge clk) begin
        prior_chg_slot_reg <= full_chg_slot;
        prior_chg_old0_reg <= full_chg_old0;
        prior_chg_old1_reg <= full_chg_old1;
    end

    // ------------------------------------------------------------------------
    // Pool root, read in stage 5 and checked in stage 6
    // ------------------------------------------------------------------------
    wire              root_ok7;
    wire [SLOT_W-1:0] root_slot7;

    generate
        if (HAS_TREE != 0) begin : g_root
            reg [`STL_NODE_W-1:0] root5_reg;

            always @(posedge clk) begin
                if (run[4]) begin
                    root5_reg <= root_value;
                end
            end

            wire [SLOT_F-1:0]  root_slot = root5_reg[SLOT_F-1:0];
            wire [SLOT_W-1:0]  root_index = root_slot[SLOT_W-1:0];
            wire               unused_root_key = ^root5_reg[`STL_NODE_W-CLASS_W-1:SLOT_F];
            wire [SLOT_F-1:0]  keep      = {SLOT_F{1'b1}} << size5;
            wire               up5       = epoch5[0] ? up_map1[root_index] : up_map0[root_index];
            wire               in_pool   = ((root_slot ^ base5) & keep) == {SLOT_F{1'b0}};

            // Full bit as stage 4 saw it, the older write winning
            wire [7:0]          undo_valid = {prior_chg_valid_reg, full_chg_valid};
            wire [8*SLOT_W-1:0] undo_slot  = {prior_chg_slot_reg, full_chg_slot};
            wire [7:0]          undo_old   = epoch5[0] ? {prior_chg_old1_reg, full_chg_old1} :
                                                         {prior_chg_old0_reg, full_chg_old0};
            reg                 full5;
            integer             u;

            always @(*) begin
                full5 = epoch5[0] ? full_map1[root_index] : full_map0[root_index];
                for (u = 0; u < 8; u = u + 1) begin
                    if (undo_valid[u] && undo_slot[u*SLOT_W +: SLOT_W] == root_index) begin
                        full5 = undo_old[u];
                    end
                end
            end

            wire               root_ok   = root5_reg[`STL_NODE_W-1 -: CLASS_W] == `STL_CLASS_FRESH &&
                                           in_pool && up5 && !full5 &&
                                           !stale_map[root_index];
            reg                root_ok6_reg;
            reg [SLOT_W-1:0]   root_slot6_reg;
            reg                root_ok7_reg;
            reg [SLOT_W-1:0]   root_slot7_reg;

            always @(posedge clk) begin
                if (run[5]) begin
                    root_ok6_reg   <= root_ok;
                    root_slot6_reg <= root_index;
                end
                if (run[6]) begin
                    root_ok7_reg   <= root_ok6_reg;
                    root_slot7_reg <= root_slot6_reg;
                end
            end

            assign root_pool  = pool4[POOL_W-1:0];
            assign root_ok7   = root_ok7_reg;
            assign root_slot7 = root_slot7_reg;
        end else begin : g_no_root
            wire unused_root = ^root_value;

            assign root_pool  = {POOL_W{1'b0}};
            assign root_ok7   = 1'b0;
            assign root_slot7 = {SLOT_W{1'b0}};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Ring fallback, stages 4 to 7
    // ------------------------------------------------------------------------
    wire              ring_found7;
    wire [SLOT_W-1:0] ring_slot7;

    stl_p2c_ring #(
        .SLOT_W (SLOT_W)
    ) u_ring (
        .clk             (clk),
        .run             (run[6:3]),
        .copy            (epoch3[0]),
        .base            (base3[SLOT_W-1:0]),
        .size_log        (size3),
        .offset          (fp3[SLOT_W-1:0]),
        .up_map0         (up_map0),
        .up_map1         (up_map1),
        .full_map0       (full_map0),
        .full_map1       (full_map1),
        .full_chg_valid  (full_chg_valid),
        .full_chg_slot   (full_chg_slot),
        .full_chg_old0   (full_chg_old0),
        .full_chg_old1   (full_chg_old1),
        .prior_chg_valid (prior_chg_valid_reg),
        .prior_chg_slot  (prior_chg_slot_reg),
        .prior_chg_old0  (prior_chg_old0_reg),
        .prior_chg_old1  (prior_chg_old1_reg),
        .ring_found      (ring_found7),
        .ring_slot       (ring_slot7)
    );

    // ------------------------------------------------------------------------
    // Stage 8: winner and result
    // ------------------------------------------------------------------------
    reg [BANKS-1:0]  wins;
    reg [SLOT_W-1:0] winner_slot;

    always @(*) begin : p_winner
        integer b;
        integer other;
        integer pair;

        pair = 0;
        wins = {BANKS{1'b1}};
        for (b = 0; b < BANKS; b = b + 1) begin
            for (other = b + 1; other < BANKS; other = other + 1) begin
                if (beats7_reg[pair]) begin
                    wins[other] = 1'b0;
                end else begin
                    wins[b] = 1'b0;
                end
                pair = pair + 1;
            end
        end
        winner_slot = {SLOT_W{1'b0}};
        for (b = 0; b < BANKS; b = b + 1) begin
            if (wins[b]) begin
                winner_slot = winner_slot | {row7_reg[b*ROW_W +: ROW_W], b[2:0]};
            end
        end
    end

    wire pool_empty = upcnt7 == 13'd0;
    wire take_p2c   = fresh7_reg && policy7 == `STL_POLICY_P2C;

    always @(posedge clk) begin
        if (run[7]) begin
            if (pool_empty) begin
                out_sel_status <= `STL_STS_EMPTY;
                out_sel_slot   <= {SLOT_W{1'b0}};
            end else if (take_p2c) begin
                out_sel_status <= `STL_STS_P2C;
                out_sel_slot   <= winner_slot;
            end else if (root_ok7) begin
                out_sel_status <= `STL_STS_ROOT;
                out_sel_slot   <= root_slot7;
            end else if (ring_found7) begin
                out_sel_status <= `STL_STS_FALLBACK;
                out_sel_slot   <= ring_slot7;
            end else begin
                out_sel_status <= `STL_STS_LIMIT;
                out_sel_slot   <= {SLOT_W{1'b0}};
            end
        end
    end

    assign out_valid    = stage_valid[STAGES];
    assign out_need_sel = stage_need[STAGES];
    assign out_ctx      = stage_ctx[STAGES];

    // ------------------------------------------------------------------------
    // Copies of the output valid
    // ------------------------------------------------------------------------
    // The selector's L15 register takes its enables from these copies, a
    // hundred flops each. They are kept apart from stage_valid[STAGES] and
    // from each other, or synthesis would merge them into one net of about
    // two thousand loads.
    genvar c;
    generate
        for (c = 0; c < `STL_VIEW_COPIES; c = c + 1) begin : g_valid_copy
            (* keep *) reg copy_reg;

            always @(posedge clk) begin
                if (rst) begin
                    copy_reg <= 1'b0;
                end else begin
                    copy_reg <= stage_valid[STAGES-1];
                end
            end

            assign out_valid_copy[c] = copy_reg;
        end
    endgenerate

endmodule
