// ============================================================================
// stl_load_feeder.v : dirty map and winner tree update feeder
// ============================================================================
`include "stl_defs.vh"

module stl_load_feeder #(
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    parameter HAS_FTAB   = `STL_DEF_HAS_FTAB,
    parameter SLOT_W     = `STL_DEF_SLOT_W,
    parameter POOL_W     = `STL_DEF_POOL_W,
    parameter INIT_W     = `STL_DEF_SLOT_W,
    parameter MARKS      = 3
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        init_active,
    input  wire [INIT_W-1:0]           init_row,

    // Candidate key changes
    input  wire [MARKS-1:0]            mark_valid,
    input  wire [MARKS*SLOT_W-1:0]     mark_slot,

    // State writes mirrored from the banks
    input  wire                        pub_wr_en,
    input  wire [SLOT_W-1:0]           pub_wr_slot,
    input  wire [`STL_LOAD_W-1:0]      pub_wr_load,
    input  wire [`STL_LOAD_W-1:0]      pub_wr_ecn,
    input  wire                        pend_wr_en,
    input  wire [SLOT_W-1:0]           pend_wr_slot,
    input  wire [`STL_PEND_ROW_W-1:0]  pend_wr_data,
    input  wire                        weight_wr_en,
    input  wire                        weight_wr_copy,
    input  wire [SLOT_W-1:0]           weight_wr_slot,
    input  wire [`STL_WEIGHT_W-1:0]    weight_wr_data,
    input  wire                        pool_wr_en,
    input  wire [SLOT_W-1:0]           pool_wr_slot,
    input  wire [POOL_W-1:0]           pool_wr_pool,
    input  wire                        pool_wr_inpool,
    input  wire                        desc_wr_en,
    input  wire [POOL_W-1:0]           desc_wr_pool,
    input  wire                        desc_wr_parity,
    input  wire                        desc_wr_policy,
    input  wire                        desc_wr_weighted,
    input  wire [`STL_LEVEL_W-1:0]     desc_wr_size_log,
    input  wire                        desc_wr_depth_on,
    input  wire                        desc_wr_ecn_on,
    input  wire [3:0]                  desc_wr_gain,

    // Flop state
    input  wire [(1<<SLOT_W)-1:0]      up_map0,
    input  wire [(1<<SLOT_W)-1:0]      up_map1,
    input  wire [(1<<SLOT_W)-1:0]      stale_map,
    input  wire [(1<<SLOT_W)-1:0]      full_map0,
    input  wire [(1<<SLOT_W)-1:0]      full_map1,
    input  wire [(1<<SLOT_W)-1:0]      pend_zero0_next,
    input  wire [(1<<SLOT_W)-1:0]      pend_zero1_next,
    input  wire [(1<<SLOT_W)-1:0]      load_zero_next,
    input  wire [3:0]                  tree_pend_shift,

    // Tree updates
    output reg                         tree_upd_valid,
    output reg  [SLOT_W-1:0]           tree_upd_slot,
    output reg  [POOL_W-1:0]           tree_upd_pool,
    output reg                         tree_upd_root_en,
    output reg  [`STL_LEVEL_W-1:0]     tree_upd_level,
    output reg  [`STL_TVAL_W-1:0]      tree_upd_value
);

    localparam N_SLOTS    = (1 << SLOT_W);
    localparam LOW_W      = (SLOT_W + 1) / 2;
    localparam HIGH_W     = SLOT_W - LOW_W;
    localparam GROUPS     = (1 << HIGH_W);
    localparam GROUP_SIZE = (1 << LOW_W);
    localparam GAIN_W     = 4;
    localparam GAIN_MAX   = (1 << GAIN_W) - 1;
    localparam ECN_FRAC   = 8;
    localparam ECN_WIDE_W = `STL_LOAD_W + GAIN_MAX;
    localparam DESC_W     = 5 + `STL_LEVEL_W + GAIN_W;
    localparam SENT_W     = `STL_TVAL_W + POOL_W + 1 + `STL_LEVEL_W;

    // Tree nodes start as the worst value, so the sent copy starts there too
    localparam [SENT_W-1:0] SENT_INIT = {`STL_CLASS_OUT, {`STL_LOAD_W{1'b1}},
                                         {(SENT_W-`STL_TVAL_W){1'b0}}};

    function [LOW_W-1:0] first_low;
        input [GROUP_SIZE-1:0] bits;
        integer i;
        begin
            first_low = {LOW_W{1'b0}};
            for (i = GROUP_SIZE - 1; i >= 0; i = i - 1) begin
                if (bits[i]) begin
                    first_low = i[LOW_W-1:0];
                end
            end
        end
    endfunction

    function [HIGH_W-1:0] first_group;
        input [GROUPS-1:0] bits;
        integer i;
        begin
            first_group = {HIGH_W{1'b0}};
            for (i = GROUPS - 1; i >= 0; i = i - 1) begin
                if (bits[i]) begin
                    first_group = i[HIGH_W-1:0];
                end
            end
        end
    endfunction

    wire [N_SLOTS-1:0] slot_one = {{(N_SLOTS-1){1'b0}}, 1'b1};

    // ========================================================================
    // Dirty map and round-robin pick
    // ========================================================================
    reg  [N_SLOTS-1:0]    dirty_reg;
    reg  [GROUPS-1:0]     group_any_reg;
    reg  [HIGH_W-1:0]     next_group_reg;
    reg                   next_valid_reg;
    reg  [HIGH_W-1:0]     group_reg;
    reg  [GROUP_SIZE-1:0] work_reg;

    wire                  pick_valid = |work_reg;
    wire [LOW_W-1:0]      pick_bit   = first_low(work_reg);
    wire [SLOT_W-1:0]     pick_slot  = {group_reg, pick_bit};
    wire [GROUP_SIZE-1:0] work_rest  = work_reg & (work_reg - 1'b1);
    wire                  load_group = (work_rest == {GROUP_SIZE{1'b0}}) && next_valid_reg &&
                                       !init_active;

    // The picked slot is cleared through a one-hot group register and the
    // lowest work bit, so no address bit fans out to every dirty bit.
    reg  [GROUPS-1:0]     group_hot_reg;
    wire [GROUP_SIZE-1:0] low_hot = work_reg ^ work_rest;
    reg  [N_SLOTS-1:0]    pick_vec;
    integer pick_group;

    always @(*) begin
        for (pick_group = 0; pick_group < GROUPS; pick_group = pick_group + 1) begin
            pick_vec[pick_group*GROUP_SIZE +: GROUP_SIZE] =
                group_hot_reg[pick_group] ? low_hot : {GROUP_SIZE{1'b0}};
        end
    end

    reg  [N_SLOTS-1:0] mark_vec;
    integer m;

    always @(*) begin
        mark_vec = {N_SLOTS{1'b0}};
        for (m = 0; m < MARKS; m = m + 1) begin
            if (mark_valid[m]) begin
                mark_vec = mark_vec | (slot_one << mark_slot[m*SLOT_W +: SLOT_W]);
            end
        end
    end

    // Full-bit changes in either copy. The last maps load without reset, so
    // a mark that they raise in the clocks after reset waits for the end of
    // the initialization sweep before it is picked.
    wire [N_SLOTS-1:0] full_vec;

    generate
        if (HAS_FTAB != 0) begin : g_full_marks
            reg [N_SLOTS-1:0] full_last0_reg;
            reg [N_SLOTS-1:0] full_last1_reg;

            always @(posedge clk) begin
                full_last0_reg <= full_map0;
                full_last1_reg <= full_map1;
            end

            assign full_vec = (full_map0 ^ full_last0_reg) | (full_map1 ^ full_last1_reg);
        end else begin : g_no_full_marks
            assign full_vec = {N_SLOTS{1'b0}};
        end
    endgenerate

    // Group summaries
    reg [GROUPS-1:0] group_any;
    reg [GROUPS-1:0] group_after;
    integer g;

    always @(*) begin
        for (g = 0; g < GROUPS; g = g + 1) begin
            group_any[g]   = |dirty_reg[g*GROUP_SIZE +: GROUP_SIZE];
            group_after[g] = group_any_reg[g] && (g > group_reg);
        end
    end

    wire [HIGH_W-1:0] next_group = (|group_after) ? first_group(group_after) :
                                                    first_group(group_any_reg);

    // Bits picked in this clock are left out of a reload of the same group
    wire [GROUP_SIZE-1:0] group_word = dirty_reg[next_group_reg*GROUP_SIZE +: GROUP_SIZE];
    wire                  same_group = pick_valid && (next_group_reg == group_reg);
    wire [GROUP_SIZE-1:0] pick_word  = same_group ? ({{(GROUP_SIZE-1){1'b0}}, 1'b1} << pick_bit) :
                                                    {GROUP_SIZE{1'b0}};

    always @(posedge clk) begin
        if (rst) begin
            dirty_reg      <= {N_SLOTS{1'b0}};
            group_any_reg  <= {GROUPS{1'b0}};
            next_group_reg <= {HIGH_W{1'b0}};
            next_valid_reg <= 1'b0;
            group_reg      <= {HIGH_W{1'b0}};
            group_hot_reg  <= {{(GROUPS-1){1'b0}}, 1'b1};
            work_reg       <= {GROUP_SIZE{1'b0}};
        end else begin
            dirty_reg      <= (dirty_reg & ~pick_vec) | mark_vec | full_vec;
            group_any_reg  <= group_any;
            next_group_reg <= next_group;
            next_valid_reg <= |group_any_reg;
            if (load_group) begin
                group_reg     <= next_group_reg;
                group_hot_reg <= {{(GROUPS-1){1'b0}}, 1'b1} << next_group_reg;
                work_reg      <= group_word & ~pick_word;
            end else begin
                work_reg  <= work_rest;
            end
        end
    end

    // ========================================================================
    // State copies read by the feeder
    // ========================================================================
    reg                    f1_valid_reg;
    reg  [SLOT_W-1:0]      f1_slot_reg;

    wire [2*`STL_LOAD_W-1:0] pub_data;
    wire [`STL_PEND_ROW_W-1:0] pend_data;
    wire [`STL_WEIGHT_W-1:0] weight0_data;
    wire [`STL_WEIGHT_W-1:0] weight1_data;
    wire [POOL_W:0]          pool_data;
    wire [SENT_W-1:0]        sent_data;
    wire [DESC_W-1:0]        desc_data;

    reg                    f2_valid_reg;

    wire                   sent_wr_en;
    wire [SLOT_W-1:0]      sent_wr_slot;
    wire [SENT_W-1:0]      sent_wr_data;

    // Published depth and ECN loads in one word
    stl_ram_1r1w #(
        .WIDTH  (2 * `STL_LOAD_W),
        .ADDR_W (SLOT_W)
    ) u_pub (
        .clk     (clk),
        .wr_en   (init_active || pub_wr_en),
        .wr_addr (init_active ? init_row[SLOT_W-1:0] : pub_wr_slot),
        .wr_data (init_active ? {(2*`STL_LOAD_W){1'b0}} : {pub_wr_ecn, pub_wr_load}),
        .rd_en   (f1_valid_reg),
        .rd_addr (f1_slot_reg),
        .rd_data (pub_data)
    );

    wire [`STL_LOAD_W-1:0]   load_data = pub_data[0 +: `STL_LOAD_W];
    wire [`STL_LOAD_W-1:0]   ecn_data  = pub_data[`STL_LOAD_W +: `STL_LOAD_W];

    stl_ram_1r1w #(
        .WIDTH  (`STL_PEND_ROW_W),
        .ADDR_W (SLOT_W)
    ) u_pend (
        .clk     (clk),
        .wr_en   (init_active || pend_wr_en),
        .wr_addr (init_active ? init_row[SLOT_W-1:0] : pend_wr_slot),
        .wr_data (init_active ? {`STL_PEND_ROW_W{1'b0}} : pend_wr_data),
        .rd_en   (f1_valid_reg),
        .rd_addr (f1_slot_reg),
        .rd_data (pend_data)
    );

    generate
        if (HAS_WEIGHT != 0) begin : g_weight
            stl_ram_1r1w #(
                .WIDTH  (`STL_WEIGHT_W),
                .ADDR_W (SLOT_W)
            ) u_weight0 (
                .clk     (clk),
                .wr_en   (init_active || (weight_wr_en && !weight_wr_copy)),
                .wr_addr (init_active ? init_row[SLOT_W-1:0] : weight_wr_slot),
                .wr_data (init_active ? {`STL_WEIGHT_W{1'b0}} : weight_wr_data),
                .rd_en   (f1_valid_reg),
                .rd_addr (f1_slot_reg),
                .rd_data (weight0_data)
            );

            stl_ram_1r1w #(
                .WIDTH  (`STL_WEIGHT_W),
                .ADDR_W (SLOT_W)
            ) u_weight1 (
                .clk     (clk),
                .wr_en   (init_active || (weight_wr_en && weight_wr_copy)),
                .wr_addr (init_active ? init_row[SLOT_W-1:0] : weight_wr_slot),
                .wr_data (init_active ? {`STL_WEIGHT_W{1'b0}} : weight_wr_data),
                .rd_en   (f1_valid_reg),
                .rd_addr (f1_slot_reg),
                .rd_data (weight1_data)
            );
        end else begin : g_no_weight
            wire unused_weight = &{1'b0, weight_wr_en, weight_wr_copy,
                                   weight_wr_slot, weight_wr_data};
            assign weight0_data = {{(`STL_WEIGHT_W-1){1'b0}}, 1'b1};
            assign weight1_data = {{(`STL_WEIGHT_W-1){1'b0}}, 1'b1};
        end
    endgenerate

    stl_ram_1r1w #(
        .WIDTH  (POOL_W + 1),
        .ADDR_W (SLOT_W)
    ) u_pool (
        .clk     (clk),
        .wr_en   (init_active || pool_wr_en),
        .wr_addr (init_active ? init_row[SLOT_W-1:0] : pool_wr_slot),
        .wr_data (init_active ? {(POOL_W+1){1'b0}} : {pool_wr_inpool, pool_wr_pool}),
        .rd_en   (f1_valid_reg),
        .rd_addr (f1_slot_reg),
        .rd_data (pool_data)
    );

    stl_ram_1r1w #(
        .WIDTH  (SENT_W),
        .ADDR_W (SLOT_W)
    ) u_sent (
        .clk     (clk),
        .wr_en   (init_active || sent_wr_en),
        .wr_addr (init_active ? init_row[SLOT_W-1:0] : sent_wr_slot),
        .wr_data (init_active ? SENT_INIT : sent_wr_data),
        .rd_en   (f1_valid_reg),
        .rd_addr (f1_slot_reg),
        .rd_data (sent_data)
    );

    // Pool descriptor fields, read with the pool number from u_pool
    stl_ram_1r1w #(
        .WIDTH  (DESC_W),
        .ADDR_W (POOL_W)
    ) u_desc (
        .clk     (clk),
        .wr_en   (init_active || desc_wr_en),
        .wr_addr (init_active ? init_row[POOL_W-1:0] : desc_wr_pool),
        .wr_data (init_active ? {DESC_W{1'b0}} :
                  {desc_wr_gain, desc_wr_ecn_on, desc_wr_depth_on, desc_wr_size_log,
                   desc_wr_weighted, desc_wr_policy, desc_wr_parity}),
        .rd_en   (f2_valid_reg),
        .rd_addr (pool_data[POOL_W-1:0]),
        .rd_data (desc_data)
    );

    // ========================================================================
    // Feeder pipeline
    // ========================================================================

    // Pick and read
    reg  [SLOT_W-1:0]      f2_slot_reg;
    reg                    f2_up0_reg;
    reg                    f2_up1_reg;
    reg                    f2_stale_reg;
    reg                    f2_full0_reg;
    reg                    f2_full1_reg;
    reg                    f2_zero0_reg;
    reg                    f2_zero1_reg;
    reg                    f2_load_zero_reg;

    always @(posedge clk) begin
        if (rst) begin
            f1_valid_reg <= 1'b0;
            f2_valid_reg <= 1'b0;
        end else begin
            f1_valid_reg <= pick_valid;
            f2_valid_reg <= f1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (pick_valid) begin
            f1_slot_reg <= pick_slot;
        end
        if (f1_valid_reg) begin
            f2_slot_reg  <= f1_slot_reg;
            f2_up0_reg   <= up_map0[f1_slot_reg];
            f2_up1_reg   <= up_map1[f1_slot_reg];
            f2_stale_reg <= stale_map[f1_slot_reg];
            f2_full0_reg <= full_map0[f1_slot_reg];
            f2_full1_reg <= full_map1[f1_slot_reg];
            f2_zero0_reg <= pend_zero0_next[f1_slot_reg];
            f2_zero1_reg <= pend_zero1_next[f1_slot_reg];
            f2_load_zero_reg <= load_zero_next[f1_slot_reg];
        end
    end

    // Read data
    reg                        f3_valid_reg;
    reg  [SLOT_W-1:0]          f3_slot_reg;
    reg  [`STL_LOAD_W-1:0]     f3_load_reg;
    reg  [`STL_LOAD_W-1:0]     f3_ecn_reg;
    reg  [`STL_PEND_ROW_W-1:0] f3_pend_reg;
    reg  [`STL_WEIGHT_W-1:0]   f3_weight0_reg;
    reg  [`STL_WEIGHT_W-1:0]   f3_weight1_reg;
    reg  [POOL_W-1:0]          f3_pool_reg;
    reg                        f3_inpool_reg;
    reg                        f3_up0_reg;
    reg                        f3_up1_reg;
    reg                        f3_stale_reg;
    reg                        f3_full0_reg;
    reg                        f3_full1_reg;
    reg                        f3_zero0_reg;
    reg                        f3_zero1_reg;
    reg  [SENT_W-1:0]          f3_sent_reg;

    // Class, pending term, ECN term and weight of the pool's active copy
    wire                       f3_parity   = desc_data[0];
    wire                       f3_policy   = desc_data[1];
    wire                       f3_weighted = desc_data[2];
    wire [`STL_LEVEL_W-1:0]    f3_size_log = desc_data[3 +: `STL_LEVEL_W];
    wire                       f3_depth_on = desc_data[3 + `STL_LEVEL_W];
    wire                       f3_ecn_on   = desc_data[4 + `STL_LEVEL_W];
    wire [GAIN_W-1:0]          f3_gain     = desc_data[5 + `STL_LEVEL_W +: GAIN_W];
    wire                       f3_up       = f3_parity ? f3_up1_reg : f3_up0_reg;
    wire                       f3_full     = f3_parity ? f3_full1_reg : f3_full0_reg;
    wire [`STL_PEND_W-1:0]     f3_half0    = f3_zero0_reg ? {`STL_PEND_W{1'b0}} : f3_pend_reg[0 +: `STL_PEND_W];
    wire [`STL_PEND_W-1:0]     f3_half1    = f3_zero1_reg ? {`STL_PEND_W{1'b0}} :
                                                            f3_pend_reg[`STL_PEND_W +: `STL_PEND_W];
    wire [`STL_PEND_W:0]       f3_total    = {1'b0, f3_half0} + {1'b0, f3_half1};
    wire [`STL_PEND_W-1:0]     f3_pend     = f3_total[`STL_PEND_W] ? {`STL_PEND_W{1'b1}} :
                                                                     f3_total[`STL_PEND_W-1:0];
    wire [`STL_CLASS_W-1:0]    f3_class    = (!f3_inpool_reg || !f3_up || f3_full) ? `STL_CLASS_OUT :
                                             f3_stale_reg ? `STL_CLASS_STALE : `STL_CLASS_FRESH;

    // ECN term, min(65535, (E << g) >> 8)
    wire [ECN_WIDE_W-1:0]      f3_ecn_wide = {{GAIN_MAX{1'b0}}, f3_ecn_reg} << f3_gain;
    wire [ECN_WIDE_W-1:0]      f3_ecn_part = f3_ecn_wide >> ECN_FRAC;
    wire [`STL_LOAD_W-1:0]     f3_ecn_term = (|f3_ecn_part[ECN_WIDE_W-1:`STL_LOAD_W]) ? {`STL_LOAD_W{1'b1}} :
                                                                                    f3_ecn_part[`STL_LOAD_W-1:0];

    reg                        f4_valid_reg;
    reg  [SLOT_W-1:0]          f4_slot_reg;
    reg  [`STL_CLASS_W-1:0]    f4_class_reg;
    reg  [`STL_LOAD_W-1:0]     f4_load_reg;
    reg  [`STL_LOAD_W-1:0]     f4_ecn_reg;
    reg  [`STL_PEND_W-1:0]     f4_pend_reg;
    reg  [`STL_WEIGHT_W-1:0]   f4_weight_reg;
    reg                        f4_weighted_reg;
    reg  [POOL_W-1:0]          f4_pool_reg;
    reg                        f4_inpool_reg;
    reg  [`STL_LEVEL_W-1:0]    f4_level_reg;
    reg  [SENT_W-1:0]          f4_sent_reg;

    // Key sum and reciprocal. The terms are never negative, so one
    // saturation of the three-term sum is exact.
    wire [`STL_LOAD_W+1:0]     f4_sum = {2'b00, f4_load_reg} + {2'b00, f4_ecn_reg} +
                                        {{(`STL_LOAD_W+2-`STL_PEND_W){1'b0}}, f4_pend_reg};
    wire [`STL_LOAD_W-1:0]     f4_key = (|f4_sum[`STL_LOAD_W+1:`STL_LOAD_W]) ? {`STL_LOAD_W{1'b1}} :
                                                                             f4_sum[`STL_LOAD_W-1:0];
    wire [`STL_RECIP_W-1:0]    f4_recip;

    stl_recip u_recip (
        .weight (f4_weight_reg),
        .recip  (f4_recip)
    );

    reg                        f5_valid_reg;
    reg  [SLOT_W-1:0]          f5_slot_reg;
    reg  [`STL_CLASS_W-1:0]    f5_class_reg;
    reg  [`STL_LOAD_W-1:0]     f5_key_reg;
    reg  [`STL_RECIP_W-1:0]    f5_recip_reg;
    reg                        f5_weighted_reg;
    reg  [POOL_W-1:0]          f5_pool_reg;
    reg                        f5_inpool_reg;
    reg  [`STL_LEVEL_W-1:0]    f5_level_reg;
    reg  [SENT_W-1:0]          f5_sent_reg;

    // Weight multiply
    wire [`STL_LOAD_W+`STL_RECIP_W-1:0] f5_product = f5_key_reg * f5_recip_reg;
    wire [`STL_LOAD_W-1:0]     f5_key = f5_weighted_reg ? f5_product[2*`STL_LOAD_W-1:`STL_LOAD_W] :
                                                          f5_key_reg;
    wire unused_product = &{1'b0, f5_product};

    reg                        f6_valid_reg;
    reg  [SLOT_W-1:0]          f6_slot_reg;
    reg  [SENT_W-1:0]          f6_entry_reg;
    reg  [SENT_W-1:0]          f6_sent_reg;

    // An update equal to the last one sent for the slot is dropped
    wire                       f6_send = f6_valid_reg && (f6_entry_reg != f6_sent_reg);

    assign sent_wr_en   = f6_send;
    assign sent_wr_slot = f6_slot_reg;
    assign sent_wr_data = f6_entry_reg;

    wire fwd3 = sent_wr_en && (sent_wr_slot == f2_slot_reg);
    wire fwd4 = sent_wr_en && (sent_wr_slot == f3_slot_reg);
    wire fwd5 = sent_wr_en && (sent_wr_slot == f4_slot_reg);
    wire fwd6 = sent_wr_en && (sent_wr_slot == f5_slot_reg);

    always @(posedge clk) begin
        if (rst) begin
            f3_valid_reg <= 1'b0;
            f4_valid_reg <= 1'b0;
            f5_valid_reg <= 1'b0;
            f6_valid_reg <= 1'b0;
        end else begin
            f3_valid_reg <= f2_valid_reg;
            f4_valid_reg <= f3_valid_reg;
            f5_valid_reg <= f4_valid_reg;
            f6_valid_reg <= f5_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (f2_valid_reg) begin
            f3_slot_reg    <= f2_slot_reg;
            f3_load_reg    <= f2_load_zero_reg ? {`STL_LOAD_W{1'b0}} : load_data;
            f3_ecn_reg     <= f2_load_zero_reg ? {`STL_LOAD_W{1'b0}} : ecn_data;
            f3_pend_reg    <= pend_data;
            f3_weight0_reg <= weight0_data;
            f3_weight1_reg <= weight1_data;
            f3_pool_reg    <= pool_data[POOL_W-1:0];
            f3_inpool_reg  <= pool_data[POOL_W];
            f3_up0_reg     <= f2_up0_reg;
            f3_up1_reg     <= f2_up1_reg;
            f3_stale_reg   <= f2_stale_reg;
            f3_full0_reg   <= f2_full0_reg;
            f3_full1_reg   <= f2_full1_reg;
            f3_zero0_reg   <= f2_zero0_reg;
            f3_zero1_reg   <= f2_zero1_reg;
            f3_sent_reg    <= fwd3 ? sent_wr_data : sent_data;
        end

        if (f3_valid_reg) begin
            f4_slot_reg     <= f3_slot_reg;
            f4_class_reg    <= f3_class;
            f4_load_reg     <= f3_depth_on ? f3_load_reg : {`STL_LOAD_W{1'b0}};
            f4_ecn_reg      <= f3_ecn_on ? f3_ecn_term : {`STL_LOAD_W{1'b0}};
            f4_pend_reg     <= (f3_policy == `STL_POLICY_LL) ? (f3_pend >> tree_pend_shift) :
                                                               {`STL_PEND_W{1'b0}};
            f4_weight_reg   <= f3_parity ? f3_weight1_reg : f3_weight0_reg;
            f4_weighted_reg <= (HAS_WEIGHT != 0) && f3_weighted;
            f4_pool_reg     <= f3_inpool_reg ? f3_pool_reg : {POOL_W{1'b0}};
            f4_inpool_reg   <= f3_inpool_reg;
            f4_level_reg    <= f3_inpool_reg ? f3_size_log : {`STL_LEVEL_W{1'b0}};
            f4_sent_reg     <= fwd4 ? sent_wr_data : f3_sent_reg;
        end

        if (f4_valid_reg) begin
            f5_slot_reg     <= f4_slot_reg;
            f5_class_reg    <= f4_class_reg;
            f5_key_reg      <= f4_key;
            f5_recip_reg    <= f4_recip;
            f5_weighted_reg <= f4_weighted_reg;
            f5_pool_reg     <= f4_pool_reg;
            f5_inpool_reg   <= f4_inpool_reg;
            f5_level_reg    <= f4_level_reg;
            f5_sent_reg     <= fwd5 ? sent_wr_data : f4_sent_reg;
        end

        if (f5_valid_reg) begin
            f6_slot_reg  <= f5_slot_reg;
            f6_entry_reg <= {f5_class_reg, f5_key, f5_pool_reg, f5_inpool_reg, f5_level_reg};
            f6_sent_reg  <= fwd6 ? sent_wr_data : f5_sent_reg;
        end
    end

    // ========================================================================
    // Tree update port
    // ========================================================================
    always @(posedge clk) begin
        if (rst) begin
            tree_upd_valid <= 1'b0;
        end else begin
            tree_upd_valid <= f6_send;
        end
    end

    always @(posedge clk) begin
        if (f6_send) begin
            tree_upd_slot    <= f6_slot_reg;
            tree_upd_value   <= f6_entry_reg[SENT_W-1 -: `STL_TVAL_W];
            tree_upd_pool    <= f6_entry_reg[`STL_LEVEL_W + 1 +: POOL_W];
            tree_upd_root_en <= f6_entry_reg[`STL_LEVEL_W];
            tree_upd_level   <= f6_entry_reg[`STL_LEVEL_W-1:0];
        end
    end

endmodule
