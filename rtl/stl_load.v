// ============================================================================
// stl_load.v : member load, pending, weights, lists and maps
// ============================================================================
`include "stl_defs.vh"

module stl_load #(
    parameter HAS_TREE   = `STL_DEF_HAS_TREE,
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    parameter HAS_FTAB   = `STL_DEF_HAS_FTAB,
    parameter SLOT_W     = `STL_DEF_SLOT_W,
    parameter POOL_W     = `STL_DEF_POOL_W
) (
    input  wire                                clk,
    input  wire                                rst,
    output wire                                load_init_done,

    // Configuration bus
    input  wire                                cfg_valid,
    input  wire [`STL_CFG_KIND_W-1:0]          cfg_kind,
    input  wire                                cfg_copy,
    input  wire [`STL_CFG_ADDR_W-1:0]          cfg_addr,
    input  wire [`STL_CFG_DATA_W-1:0]          cfg_data,
    input  wire [3:0]                          tree_pend_shift,

    // Sampler reads
    input  wire [`STL_BANKS-1:0]               list_rd_en,
    input  wire                                list_rd_copy,
    input  wire [`STL_BANKS*(SLOT_W-3)-1:0]    list_rd_row,
    output wire [`STL_BANKS*(SLOT_W-3)-1:0]    list_rd_data,
    input  wire [`STL_BANKS-1:0]               state_rd_en,
    input  wire                                state_rd_copy,
    input  wire [`STL_BANKS*(SLOT_W-3)-1:0]    state_rd_row,
    output wire [`STL_BANKS*`STL_LOAD_W-1:0]   state_rd_load,
    output wire [`STL_BANKS*`STL_LOAD_W-1:0]   state_rd_ecn,
    output wire [`STL_BANKS*`STL_PEND_W-1:0]   state_rd_pend,
    output wire [`STL_BANKS*`STL_WEIGHT_W-1:0] state_rd_weight,

    // Admin and stale maps
    output reg  [(1<<SLOT_W)-1:0]              up_map0,
    output reg  [(1<<SLOT_W)-1:0]              up_map1,
    output reg  [(1<<SLOT_W)-1:0]              keep_map0,
    output reg  [(1<<SLOT_W)-1:0]              keep_map1,
    output reg  [(1<<SLOT_W)-1:0]              stale_map,

    // Full maps of the live counts
    input  wire [(1<<SLOT_W)-1:0]              full_map0,
    input  wire [(1<<SLOT_W)-1:0]              full_map1,

    // Pending increments from the selector
    input  wire                                pend_inc_valid,
    input  wire [SLOT_W-1:0]                   pend_inc_slot,

    // Telemetry writes
    input  wire                                tel_wr_valid,
    output wire                                tel_wr_ready,
    input  wire                                tel_wr_kind,
    input  wire [SLOT_W-1:0]                   tel_wr_slot,
    input  wire                                tel_wr_load_en,
    input  wire [`STL_LOAD_W-1:0]              tel_wr_load,
    input  wire                                tel_wr_ecn_en,
    input  wire [`STL_LOAD_W-1:0]              tel_wr_ecn,
    input  wire                                tel_wr_fresh,
    input  wire                                tel_wr_retire,
    input  wire                                tel_wr_pclear,

    // Tree updates
    output wire                                tree_upd_valid,
    output wire [SLOT_W-1:0]                   tree_upd_slot,
    output wire [POOL_W-1:0]                   tree_upd_pool,
    output wire                                tree_upd_root_en,
    output wire [`STL_LEVEL_W-1:0]             tree_upd_level,
    output wire [`STL_TVAL_W-1:0]              tree_upd_value
);

    localparam N_SLOTS = (1 << SLOT_W);
    localparam ROW_W   = SLOT_W - `STL_BANK_W;
    localparam ROWS    = (1 << ROW_W);
    localparam INIT_W  = (SLOT_W > POOL_W) ? SLOT_W : POOL_W;
    localparam CFG_W   = `STL_DESC_WEIGHTED + 1;
    localparam GAIN_W  = 4;

    // Clocks from the last telemetry write of a record to its pending clear
    localparam CLEAR_DELAY = (HAS_FTAB != 0) ? 4 : 0;

    wire [N_SLOTS-1:0] slot_one = {{(N_SLOTS-1){1'b0}}, 1'b1};

    // ========================================================================
    // Initialization sweep
    // ========================================================================
    reg [INIT_W-1:0] init_row_reg;
    reg              init_active_reg;
    reg              init_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_row_reg    <= {INIT_W{1'b0}};
            init_active_reg <= 1'b1;
            init_done_reg   <= 1'b0;
        end else if (init_active_reg) begin
            init_row_reg <= init_row_reg + 1'b1;
            if (&init_row_reg) begin
                init_active_reg <= 1'b0;
                init_done_reg   <= 1'b1;
            end
        end
    end

    assign load_init_done = init_done_reg;

    // ========================================================================
    // Configuration stage
    // ========================================================================
    reg                        c1_valid_reg;
    reg [`STL_CFG_KIND_W-1:0]  c1_kind_reg;
    reg                        c1_copy_reg;
    reg [`STL_CFG_ADDR_W-1:0]  c1_addr_reg;
    reg [CFG_W-1:0]            c1_data_reg;
    reg                        c1_depth_on_reg;
    reg                        c1_ecn_on_reg;
    reg [GAIN_W-1:0]           c1_gain_reg;

    always @(posedge clk) begin
        if (rst) begin
            c1_valid_reg <= 1'b0;
        end else begin
            c1_valid_reg <= cfg_valid;
        end
    end

    always @(posedge clk) begin
        if (cfg_valid) begin
            c1_kind_reg <= cfg_kind;
            c1_copy_reg <= cfg_copy;
            c1_addr_reg <= cfg_addr;
            c1_data_reg <= cfg_data[CFG_W-1:0];
            c1_depth_on_reg <= cfg_data[`STL_DESC_KEY_DEPTH];
            c1_ecn_on_reg   <= cfg_data[`STL_DESC_KEY_ECN];
            c1_gain_reg     <= cfg_data[`STL_DESC_GAIN];
        end
    end

    wire [`STL_EPOCH_W-1:0]    c1_epoch     = c1_data_reg[`STL_DESC_EPOCH];
    wire [SLOT_W-1:0]          c1_slot      = c1_addr_reg[SLOT_W-1:0];
    wire [`STL_BANK_W-1:0]     c1_bank      = c1_slot[`STL_BANK_W-1:0];
    wire [ROW_W-1:0]           c1_row       = c1_slot[SLOT_W-1:`STL_BANK_W];
    wire                       c1_is_slot   = c1_valid_reg && (c1_kind_reg == `STL_CFG_SLOT);
    wire                       c1_is_list   = c1_valid_reg && (c1_kind_reg == `STL_CFG_LIST);
    wire                       c1_is_desc   = c1_valid_reg && (c1_kind_reg == `STL_CFG_DESC);
    wire                       c1_is_tslot  = c1_valid_reg && (c1_kind_reg == `STL_CFG_TSLOT);
    wire                       c1_is_dirty  = c1_valid_reg && (c1_kind_reg == `STL_CFG_DIRTY);
    wire                       c1_reset     = c1_is_slot && c1_data_reg[`STL_CFGS_RESET];
    wire [`STL_BANK_W-1:0]     c1_list_bank = c1_addr_reg[`STL_CFGL_BANK];
    wire [ROW_W-1:0]           c1_list_row  = c1_addr_reg[ROW_W-1:0];

    wire unused_cfg = &{1'b0, cfg_data[`STL_CFG_DATA_W-1:CFG_W], c1_addr_reg,
                        c1_data_reg, c1_epoch, c1_is_desc, c1_is_dirty, c1_is_tslot,
                        c1_depth_on_reg, c1_ecn_on_reg, c1_gain_reg};

    // ========================================================================
    // Telemetry writes
    // ========================================================================

    // Writes are never held back, because the pending retires below count
    // on their timing. A slot reset zeroes both published values through a
    // flag instead of their rows.
    assign tel_wr_ready = init_done_reg;

    wire                   tel_accept   = tel_wr_valid && tel_wr_ready;
    wire                   tel_record   = tel_accept && (tel_wr_kind == `STL_TW_ACCEPT);
    wire                   tel_stale    = tel_accept && (tel_wr_kind == `STL_TW_STALE);
    wire                   stale_set    = tel_stale && tel_wr_load_en;
    wire                   stale_reset  = tel_stale && !tel_wr_load_en;
    wire                   tel_fresh    = tel_record && tel_wr_fresh;
    wire                   tel_retire   = tel_record && tel_wr_retire;
    wire                   tel_pclear   = tel_record && tel_wr_pclear;
    wire [`STL_BANK_W-1:0] tel_bank     = tel_wr_slot[`STL_BANK_W-1:0];
    wire [ROW_W-1:0]       tel_row      = tel_wr_slot[SLOT_W-1:`STL_BANK_W];

    // Both published values share one RAM word. A record write carries the
    // telemetry unit's current value of each, so a write of either value
    // rewrites the whole word. While the flag of a slot reset is still set,
    // the value that the record does not publish is written as zero, so the
    // flag can clear.
    reg  [(1<<SLOT_W)-1:0] load_zero_reg;

    wire                   tel_zeroed   = load_zero_reg[tel_wr_slot];
    wire                   tel_pub_wr   = tel_record && (tel_wr_load_en || tel_wr_ecn_en);
    wire [`STL_LOAD_W-1:0] tel_load     = (tel_wr_load_en || !tel_zeroed) ? tel_wr_load : {`STL_LOAD_W{1'b0}};
    wire [`STL_LOAD_W-1:0] tel_ecn      = (tel_wr_ecn_en || !tel_zeroed) ? tel_wr_ecn : {`STL_LOAD_W{1'b0}};

    // ========================================================================
    // Pending retires of records
    // ========================================================================
    // The telemetry unit takes a record at most every four clocks and sends
    // the writes of its mapped slots in the clocks 9 to 12 after acceptance,
    // first entry first. The retires of one record are gathered and applied
    // together 12 clocks after acceptance (16 with the flow table), in the
    // clock in which the increments of lookups accepted with the record
    // arrive. Such an increment counts in the young generation that the
    // retire opens, which keeps the count in acceptance order. Every record
    // write opens or fills the window, whatever its flags, so the release
    // clock stays tied to the record's acceptance. A write with pclear
    // clears both generations.
    reg                    window_active_reg;
    reg  [1:0]             window_pos_reg;
    reg  [2:0]             gather_retire_reg;
    reg  [2:0]             gather_pclear_reg;
    reg  [3*SLOT_W-1:0]    gather_slot_reg;

    wire [1:0]             window_pos     = window_active_reg ? window_pos_reg : 2'd0;
    wire                   window_last    = window_active_reg && (window_pos_reg == 2'd3);
    wire [3:0]             release_retire = window_last ? {tel_retire, gather_retire_reg} : 4'd0;
    wire [3:0]             release_pclear = window_last ? {tel_pclear, gather_pclear_reg} : 4'd0;
    wire [4*SLOT_W-1:0]    release_slot   = {tel_wr_slot, gather_slot_reg};

    always @(posedge clk) begin
        if (rst) begin
            window_active_reg <= 1'b0;
            window_pos_reg    <= 2'd0;
            gather_retire_reg <= 3'd0;
            gather_pclear_reg <= 3'd0;
        end else if (window_active_reg) begin
            window_pos_reg <= window_pos_reg + 1'b1;
            if (window_last) begin
                window_active_reg <= 1'b0;
                gather_retire_reg <= 3'd0;
                gather_pclear_reg <= 3'd0;
            end else if (tel_record) begin
                gather_retire_reg[window_pos_reg] <= tel_wr_retire;
                gather_pclear_reg[window_pos_reg] <= tel_wr_pclear;
            end
        end else if (tel_record) begin
            window_active_reg <= 1'b1;
            window_pos_reg    <= 2'd1;
            gather_retire_reg <= {2'b00, tel_wr_retire};
            gather_pclear_reg <= {2'b00, tel_wr_pclear};
        end
    end

    always @(posedge clk) begin
        if (tel_record && !window_last) begin
            gather_slot_reg[window_pos*SLOT_W +: SLOT_W] <= tel_wr_slot;
        end
    end

    // Delay to the increment arrival of the build
    wire [3:0]             clear_retire;
    wire [3:0]             clear_pclear;
    wire [4*SLOT_W-1:0]    clear_slot;

    generate
        if (CLEAR_DELAY != 0) begin : g_clear_delay
            reg [3:0]          delay_retire_reg [1:CLEAR_DELAY];
            reg [3:0]          delay_pclear_reg [1:CLEAR_DELAY];
            reg [4*SLOT_W-1:0] delay_slot_reg   [1:CLEAR_DELAY];
            integer            d;

            always @(posedge clk) begin
                if (rst) begin
                    for (d = 1; d <= CLEAR_DELAY; d = d + 1) begin
                        delay_retire_reg[d] <= 4'd0;
                        delay_pclear_reg[d] <= 4'd0;
                    end
                end else begin
                    delay_retire_reg[1] <= release_retire;
                    delay_pclear_reg[1] <= release_pclear;
                    for (d = 2; d <= CLEAR_DELAY; d = d + 1) begin
                        delay_retire_reg[d] <= delay_retire_reg[d-1];
                        delay_pclear_reg[d] <= delay_pclear_reg[d-1];
                    end
                end
            end

            always @(posedge clk) begin
                delay_slot_reg[1] <= release_slot;
                for (d = 2; d <= CLEAR_DELAY; d = d + 1) begin
                    delay_slot_reg[d] <= delay_slot_reg[d-1];
                end
            end

            assign clear_retire = delay_retire_reg[CLEAR_DELAY];
            assign clear_pclear = delay_pclear_reg[CLEAR_DELAY];
            assign clear_slot   = delay_slot_reg[CLEAR_DELAY];
        end else begin : g_clear_now
            assign clear_retire = release_retire;
            assign clear_pclear = release_pclear;
            assign clear_slot   = release_slot;
        end
    endgenerate

    wire [3:0] clear_valid = clear_retire | clear_pclear;

    wire [N_SLOTS-1:0] clear_vec =
        (clear_retire[0] ? (slot_one << clear_slot[0*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}}) |
        (clear_retire[1] ? (slot_one << clear_slot[1*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}}) |
        (clear_retire[2] ? (slot_one << clear_slot[2*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}}) |
        (clear_retire[3] ? (slot_one << clear_slot[3*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}});

    wire [N_SLOTS-1:0] pclear_vec =
        (clear_pclear[0] ? (slot_one << clear_slot[0*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}}) |
        (clear_pclear[1] ? (slot_one << clear_slot[1*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}}) |
        (clear_pclear[2] ? (slot_one << clear_slot[2*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}}) |
        (clear_pclear[3] ? (slot_one << clear_slot[3*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}});

    // ========================================================================
    // Pending generations
    // ========================================================================
    // Each count row holds two halves {C1, C0}, and gen_reg names the young
    // half of each slot. A retire flips gen_reg and flags the half that
    // becomes young as zero, so two retires between increments flag both.
    reg  [N_SLOTS-1:0]         gen_reg;
    reg  [N_SLOTS-1:0]         zero0_reg;
    reg  [N_SLOTS-1:0]         zero1_reg;
    wire [N_SLOTS-1:0]         gen_next;
    wire [N_SLOTS-1:0]         zero0_next;
    wire [N_SLOTS-1:0]         zero1_next;

    reg                        i1_valid_reg;
    reg  [SLOT_W-1:0]          i1_slot_reg;
    reg                        i1_gen_reg;
    reg                        i1_zero0_reg;
    reg                        i1_zero1_reg;
    wire [`STL_PEND_ROW_W-1:0] i1_row_data;

    reg                        i2_valid_reg;
    reg  [SLOT_W-1:0]          i2_slot_reg;
    reg  [`STL_PEND_W-1:0]     i2_sum_reg;

    wire                   inc_accept = pend_inc_valid && init_done_reg;

    // Flag sets and consumption
    wire [N_SLOTS-1:0] wipe_vec = pclear_vec | (c1_reset ? (slot_one << c1_slot) : {N_SLOTS{1'b0}});
    wire [N_SLOTS-1:0] zero_use = i1_valid_reg ? (slot_one << i1_slot_reg) : {N_SLOTS{1'b0}};

    // A flag set in the clock of a consuming write wins, so a retire that
    // meets the write still empties the new young half.
    assign gen_next   = gen_reg ^ clear_vec;
    assign zero0_next = (clear_vec & gen_reg) | wipe_vec | (zero0_reg & ~zero_use);
    assign zero1_next = (clear_vec & ~gen_reg) | wipe_vec | (zero1_reg & ~zero_use);

    // Increment row
    wire [`STL_PEND_W-1:0]     i1_half0   = i1_zero0_reg ? {`STL_PEND_W{1'b0}} :
                                                           i1_row_data[0 +: `STL_PEND_W];
    wire [`STL_PEND_W-1:0]     i1_half1   = i1_zero1_reg ? {`STL_PEND_W{1'b0}} :
                                                           i1_row_data[`STL_PEND_W +: `STL_PEND_W];
    wire [`STL_PEND_W-1:0]     i1_young   = i1_gen_reg ? i1_half1 : i1_half0;
    wire [`STL_PEND_W-1:0]     i1_raised  = (&i1_young) ? i1_young : (i1_young + 1'b1);
    wire [`STL_PEND_ROW_W-1:0] i1_row_next = i1_gen_reg ? {i1_raised, i1_half0} : {i1_half1, i1_raised};
    wire [`STL_PEND_W:0]       i1_total   = {1'b0, i1_half0} + {1'b0, i1_half1};
    wire [`STL_PEND_W-1:0]     i1_sum     = i1_total[`STL_PEND_W] ? {`STL_PEND_W{1'b1}} :
                                                                   i1_total[`STL_PEND_W-1:0];

    // Back-to-back increments of one slot need no forwarding because the
    // RAM returns the row written in the clock of the read.
    stl_ram_1r1w #(
        .WIDTH  (`STL_PEND_ROW_W),
        .ADDR_W (SLOT_W)
    ) u_pend_inc (
        .clk     (clk),
        .wr_en   (init_active_reg || i1_valid_reg),
        .wr_addr (init_active_reg ? init_row_reg[SLOT_W-1:0] : i1_slot_reg),
        .wr_data (init_active_reg ? {`STL_PEND_ROW_W{1'b0}} : i1_row_next),
        .rd_en   (inc_accept),
        .rd_addr (pend_inc_slot),
        .rd_data (i1_row_data)
    );

    always @(posedge clk) begin
        if (rst) begin
            gen_reg      <= {N_SLOTS{1'b0}};
            zero0_reg    <= {N_SLOTS{1'b0}};
            zero1_reg    <= {N_SLOTS{1'b0}};
            i1_valid_reg <= 1'b0;
            i2_valid_reg <= 1'b0;
        end else begin
            gen_reg      <= gen_next;
            zero0_reg    <= zero0_next;
            zero1_reg    <= zero1_next;
            i1_valid_reg <= inc_accept;
            i2_valid_reg <= i1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (inc_accept) begin
            i1_slot_reg  <= pend_inc_slot;
            i1_gen_reg   <= gen_next[pend_inc_slot];
            i1_zero0_reg <= zero0_next[pend_inc_slot];
            i1_zero1_reg <= zero1_next[pend_inc_slot];
        end
        if (i1_valid_reg) begin
            i2_slot_reg <= i1_slot_reg;
            i2_sum_reg  <= i1_sum;
        end
    end

    // The sum before the increment tells whether pend >> TPEND_SHIFT moves:
    // it does when the low shifted-out bits are all ones and the sum is not
    // saturated.
    wire [`STL_PEND_W-1:0] shift_mask = ~({`STL_PEND_W{1'b1}} << tree_pend_shift);
    wire                   inc_mark   = i2_valid_reg && ((i2_sum_reg & shift_mask) == shift_mask) &&
                                        !(&i2_sum_reg);

    // ========================================================================
    // Admin and stale maps
    // ========================================================================
    wire [N_SLOTS-1:0] c1_vec     = slot_one << c1_slot;
    wire [N_SLOTS-1:0] tel_vec    = slot_one << tel_wr_slot;

    // Up and keep map writes, built a group of MAP_GROUP slots at a time from
    // copies of the slot strobe and the admin flags taken beside the c1
    // registers. The copies are kept so that synthesis does not merge them
    // back into one net that loads all 8,192 flops of a map pair.
    localparam MAP_GROUP  = 64;
    localparam MAP_GROUPS = N_SLOTS / MAP_GROUP;

    wire               cfg_is_slot = cfg_valid && (cfg_kind == `STL_CFG_SLOT);
    wire [1:0]         cfg_admin   = cfg_data[`STL_CFGS_ADMIN];
    wire [N_SLOTS-1:0] slot_copy0;
    wire [N_SLOTS-1:0] slot_copy1;
    wire [N_SLOTS-1:0] slot_up;
    wire [N_SLOTS-1:0] slot_keep;

    genvar m;
    generate
        for (m = 0; m < MAP_GROUPS; m = m + 1) begin : g_map_group
            (* keep *) reg write0_reg;
            (* keep *) reg write1_reg;
            (* keep *) reg up_reg;
            (* keep *) reg keep_reg;

            always @(posedge clk) begin
                if (rst) begin
                    write0_reg <= 1'b0;
                    write1_reg <= 1'b0;
                end else begin
                    write0_reg <= cfg_is_slot && !cfg_copy;
                    write1_reg <= cfg_is_slot && cfg_copy;
                end
            end

            // No enable, because the flags are read only under a slot strobe
            always @(posedge clk) begin
                up_reg   <= (cfg_admin == `STL_ADMIN_UP);
                keep_reg <= (cfg_admin == `STL_ADMIN_UP) || (cfg_admin == `STL_ADMIN_DRAIN);
            end

            wire [MAP_GROUP-1:0] group_vec = c1_vec[m*MAP_GROUP +: MAP_GROUP];

            assign slot_copy0[m*MAP_GROUP +: MAP_GROUP] = write0_reg ? group_vec : {MAP_GROUP{1'b0}};
            assign slot_copy1[m*MAP_GROUP +: MAP_GROUP] = write1_reg ? group_vec : {MAP_GROUP{1'b0}};
            assign slot_up[m*MAP_GROUP +: MAP_GROUP]    = {MAP_GROUP{up_reg}};
            assign slot_keep[m*MAP_GROUP +: MAP_GROUP]  = {MAP_GROUP{keep_reg}};
        end
    endgenerate

    // Stale marks change only by telemetry writes, so they follow the order
    // of the telemetry unit. A slot reset from MEMBER_ADD clears the mark
    // through that unit rather than from the bus, because a sweep step that
    // marked the slot just before the reset can still be on its way.
    wire [N_SLOTS-1:0] stale_cfg  = stale_reset ? (stale_map & ~tel_vec) : stale_map;
    wire [N_SLOTS-1:0] stale_next = stale_set ? (stale_cfg | tel_vec) :
                                    tel_fresh ? (stale_cfg & ~tel_vec) : stale_cfg;

    // Value flags: a slot reset makes both values read zero until a record
    // writes one of them. A reset in the clock of the write wins.
    wire [N_SLOTS-1:0] load_zero_next = (c1_reset ? c1_vec : {N_SLOTS{1'b0}}) |
                                        (load_zero_reg & ~(tel_pub_wr ? tel_vec : {N_SLOTS{1'b0}}));

    always @(posedge clk) begin
        if (rst) begin
            up_map0   <= {N_SLOTS{1'b0}};
            up_map1   <= {N_SLOTS{1'b0}};
            keep_map0 <= {N_SLOTS{1'b0}};
            keep_map1 <= {N_SLOTS{1'b0}};
            stale_map <= {N_SLOTS{1'b0}};
            load_zero_reg <= {N_SLOTS{1'b0}};
        end else begin
            up_map0   <= (up_map0   & ~slot_copy0) | (slot_up   & slot_copy0);
            up_map1   <= (up_map1   & ~slot_copy1) | (slot_up   & slot_copy1);
            keep_map0 <= (keep_map0 & ~slot_copy0) | (slot_keep & slot_copy0);
            keep_map1 <= (keep_map1 & ~slot_copy1) | (slot_keep & slot_copy1);
            stale_map <= stale_next;
            load_zero_reg <= load_zero_next;
        end
    end

    // ========================================================================
    // Banks
    // ========================================================================
    genvar j;
    generate
        for (j = 0; j < `STL_BANKS; j = j + 1) begin : g_bank
            wire [ROWS-1:0] bank_zero0;
            wire [ROWS-1:0] bank_zero1;
            wire [ROWS-1:0] bank_load_zero;
            genvar r;
            for (r = 0; r < ROWS; r = r + 1) begin : g_row
                assign bank_zero0[r]     = zero0_next[r*`STL_BANKS + j];
                assign bank_zero1[r]     = zero1_next[r*`STL_BANKS + j];
                assign bank_load_zero[r] = load_zero_next[r*`STL_BANKS + j];
            end

            wire pub_tel  = tel_pub_wr && (tel_bank == j);
            wire pend_wr  = i1_valid_reg && (i1_slot_reg[`STL_BANK_W-1:0] == j);

            stl_load_bank #(
                .HAS_WEIGHT (HAS_WEIGHT),
                .ROW_W      (ROW_W)
            ) u_bank (
                .clk             (clk),
                .list_rd_en      (list_rd_en[j]),
                .list_rd_copy    (list_rd_copy),
                .list_rd_row     (list_rd_row[j*ROW_W +: ROW_W]),
                .list_rd_data    (list_rd_data[j*ROW_W +: ROW_W]),
                .state_rd_en     (state_rd_en[j]),
                .state_rd_copy   (state_rd_copy),
                .state_rd_row    (state_rd_row[j*ROW_W +: ROW_W]),
                .state_rd_load   (state_rd_load[j*`STL_LOAD_W +: `STL_LOAD_W]),
                .state_rd_ecn    (state_rd_ecn[j*`STL_LOAD_W +: `STL_LOAD_W]),
                .state_rd_pend   (state_rd_pend[j*`STL_PEND_W +: `STL_PEND_W]),
                .state_rd_weight (state_rd_weight[j*`STL_WEIGHT_W +: `STL_WEIGHT_W]),
                .pend_zero0      (bank_zero0),
                .pend_zero1      (bank_zero1),
                .load_zero       (bank_load_zero),
                .list_wr_en      (init_active_reg || (c1_is_list && (c1_list_bank == j))),
                .list_wr_addr    (init_active_reg ? init_row_reg[ROW_W:0] : {c1_copy_reg, c1_list_row}),
                .list_wr_data    (init_active_reg ? {ROW_W{1'b0}} : c1_data_reg[ROW_W-1:0]),
                .pub_wr_en       (init_active_reg || pub_tel),
                .pub_wr_row      (init_active_reg ? init_row_reg[ROW_W-1:0] : tel_row),
                .pub_wr_load     (init_active_reg ? {`STL_LOAD_W{1'b0}} : tel_load),
                .pub_wr_ecn      (init_active_reg ? {`STL_LOAD_W{1'b0}} : tel_ecn),
                .pend_wr_en      (init_active_reg || pend_wr),
                .pend_wr_row     (init_active_reg ? init_row_reg[ROW_W-1:0] : i1_slot_reg[SLOT_W-1:`STL_BANK_W]),
                .pend_wr_data    (init_active_reg ? {`STL_PEND_ROW_W{1'b0}} : i1_row_next),
                .weight_wr_en    (init_active_reg || (c1_is_slot && (c1_bank == j))),
                .weight_wr_addr  (init_active_reg ? init_row_reg[ROW_W:0] : {c1_copy_reg, c1_row}),
                .weight_wr_data  (init_active_reg ? {`STL_WEIGHT_W{1'b0}} : c1_data_reg[`STL_CFGS_WEIGHT])
            );
        end
    endgenerate

    // ========================================================================
    // Dirty map and tree feeder
    // ========================================================================
    generate
        if (HAS_TREE != 0) begin : g_feeder
            // Only a record in its pool's key marks its slot, and not when it
            // changes nothing: no value write and the slot is not stale.
            // Every pending retire or clear marks its slot again when it
            // lands.
            wire tel_mark = tel_record ? (tel_wr_fresh && (tel_wr_load_en || tel_wr_ecn_en ||
                                                           stale_map[tel_wr_slot])) :
                            tel_stale && (tel_wr_load_en != stale_map[tel_wr_slot]);
            wire cfg_mark = c1_is_slot || c1_is_tslot || c1_is_dirty;

            stl_load_feeder #(
                .HAS_WEIGHT (HAS_WEIGHT),
                .HAS_FTAB   (HAS_FTAB),
                .SLOT_W     (SLOT_W),
                .POOL_W     (POOL_W),
                .INIT_W     (INIT_W),
                .MARKS      (7)
            ) u_feeder (
                .clk              (clk),
                .rst              (rst),
                .init_active      (init_active_reg),
                .init_row         (init_row_reg),
                .mark_valid       ({clear_valid, inc_mark, cfg_mark, tel_mark}),
                .mark_slot        ({clear_slot, i2_slot_reg, c1_slot, tel_wr_slot}),
                .pub_wr_en        (tel_pub_wr),
                .pub_wr_slot      (tel_wr_slot),
                .pub_wr_load      (tel_load),
                .pub_wr_ecn       (tel_ecn),
                .pend_wr_en       (i1_valid_reg),
                .pend_wr_slot     (i1_slot_reg),
                .pend_wr_data     (i1_row_next),
                .weight_wr_en     (c1_is_slot),
                .weight_wr_copy   (c1_copy_reg),
                .weight_wr_slot   (c1_slot),
                .weight_wr_data   (c1_data_reg[`STL_CFGS_WEIGHT]),
                .pool_wr_en       (c1_is_slot),
                .pool_wr_slot     (c1_slot),
                .pool_wr_pool     (c1_data_reg[`STL_CFGS_POOL]),
                .pool_wr_inpool   (c1_data_reg[`STL_CFGS_INPOOL]),
                .desc_wr_en       (c1_is_desc),
                .desc_wr_pool     (c1_addr_reg[POOL_W-1:0]),
                .desc_wr_parity   (c1_epoch[0]),
                .desc_wr_policy   (c1_data_reg[`STL_DESC_POLICY]),
                .desc_wr_weighted (c1_data_reg[`STL_DESC_WEIGHTED]),
                .desc_wr_size_log (c1_data_reg[`STL_DESC_SIZE_LOG]),
                .desc_wr_depth_on (c1_depth_on_reg),
                .desc_wr_ecn_on   (c1_ecn_on_reg),
                .desc_wr_gain     (c1_gain_reg),
                .up_map0          (up_map0),
                .up_map1          (up_map1),
                .stale_map        (stale_map),
                .full_map0        (full_map0),
                .full_map1        (full_map1),
                .pend_zero0_next  (zero0_next),
                .pend_zero1_next  (zero1_next),
                .load_zero_next   (load_zero_next),
                .tree_pend_shift  (tree_pend_shift),
                .tree_upd_valid   (tree_upd_valid),
                .tree_upd_slot    (tree_upd_slot),
                .tree_upd_pool    (tree_upd_pool),
                .tree_upd_root_en (tree_upd_root_en),
                .tree_upd_level   (tree_upd_level),
                .tree_upd_value   (tree_upd_value)
            );
        end else begin : g_no_feeder
            wire unused_feeder = &{1'b0, tree_pend_shift, i2_slot_reg, c1_copy_reg, inc_mark,
                                   clear_valid, full_map0, full_map1};
            assign tree_upd_valid   = 1'b0;
            assign tree_upd_slot    = {SLOT_W{1'b0}};
            assign tree_upd_pool    = {POOL_W{1'b0}};
            assign tree_upd_root_en = 1'b0;
            assign tree_upd_level   = {`STL_LEVEL_W{1'b0}};
            assign tree_upd_value   = {`STL_TVAL_W{1'b0}};
        end
    endgenerate

endmodule
