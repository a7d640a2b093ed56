// ============================================================================
// stl_ftab.v : two-choice flow table with stash and write merging
// ============================================================================
`include "stl_defs.vh"

module stl_ftab #(
    parameter HAS_ECC = `STL_DEF_HAS_ECC,
    parameter SLOT_W  = `STL_DEF_SLOT_W,
    // Pool width is kept for a uniform parameter set and not used here
    // verilator lint_off UNUSEDPARAM
    parameter POOL_W  = `STL_DEF_POOL_W,
    // verilator lint_on UNUSEDPARAM
    parameter BKT_W   = `STL_DEF_BKT_W
) (
    input  wire                                      clk,
    input  wire                                      rst,
    output wire                                      ftab_init_done,

    input  wire                                      in_valid,
    input  wire [`STL_LOC_WAYS-1:0]                  in_ram_valid,
    input  wire [`STL_CTX_W-1:0]                     in_ctx,

    input  wire [(1<<SLOT_W)-1:0]                    keep_map0,
    input  wire [(1<<SLOT_W)-1:0]                    keep_map1,

    input  wire                                      ecc_inject_arm,
    input  wire [6:0]                                ecc_inject_bit_a,
    input  wire [6:0]                                ecc_inject_bit_b,
    input  wire                                      ecc_inject_double,
    output wire                                      ecc_inject_done,

    output wire                                      ev_valid,
    output wire [`STL_EV_W-1:0]                      ev_data,
    output wire [3:0]                                ecc_corr_count,

    // Bucket view of the lookup at L14
    output wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       view_way_data,
    output wire [`STL_LOC_WAYS-1:0]                  view_way_hit,
    output wire [`STL_LOC_WAYS-1:0]                  view_way_corr,
    output wire [`STL_LOC_WAYS-1:0]                  view_way_lost,
    output wire [`STL_LOC_WAYS-1:0]                  view_way_stored,
    output wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] view_way_syndrome,
    output wire [1:0]                                view_key_eq,
    output wire [1:0]                                view_bkt_a_eq,
    output wire [1:0]                                view_bkt_b_eq,
    output wire [`STL_STASH*`STL_ENT_W-1:0]          view_stash,
    output wire                                      view_inject_corr,
    output wire                                      view_inject_lost,
    output wire                                      view_inject_stored,
    output wire [`STL_ENT_CHECK_W-1:0]               view_inject_syndrome,

    // Table writes decided at L16
    input  wire [BKT_W-1:0]                          wb_bkt_a,
    input  wire [BKT_W-1:0]                          wb_bkt_b,
    input  wire [`STL_LOC_N-1:0]                     wb_new,
    input  wire [`STL_ENT_W-1:0]                     wb_entry,
    input  wire                                      wb_new_flow,
    input  wire [`STL_LOC_N-1:0]                     wb_inv,
    input  wire                                      wb_restamp,
    input  wire [`STL_LOC_WAYS-1:0]                  wb_scrub,
    input  wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       wb_scrub_data,
    input  wire                                      wb_ecc_valid,
    input  wire [`STL_EV_W-1:0]                      wb_ecc_data,
    input  wire [3:0]                                wb_ecc_corr,

    output wire                                      out_valid,
    output wire [`STL_CTX_W-1:0]                     out_ctx,
    output wire                                      out_need_sel
);

    localparam WAYS    = `STL_LOC_WAYS;
    localparam STASH   = `STL_STASH;
    localparam ENT_W   = `STL_ENT_W;
    localparam CHK_W   = `STL_ENT_CHECK_W;
    localparam FP_W    = `STL_FP_W;
    localparam SLOT_F  = `STL_SLOT_MAX_W;
    localparam CTX_W   = `STL_CTX_W;
    localparam TICK_W  = `STL_TICK_W;
    localparam FTICK_W = `STL_FTICK_W;
    localparam GAP_W   = `STL_GAP_W;

    // Older operations checked by the early hazard check, by clock distance
    localparam NEAR    = 11;

    // ------------------------------------------------------------------------
    // Pipeline registers shared by every stage
    // ------------------------------------------------------------------------
    // Stages 3 to 14 follow the lookup, 15 and 16 shadow the selector stages
    // so that the hazard check and the merges can compare with them.
    reg               valid_reg  [3:16];
    reg               scan_reg   [3:16];
    reg               rst_reg    [3:16];
    reg               active_reg [3:16];
    reg  [FP_W-1:0]   fp_reg     [3:16];
    reg  [BKT_W-1:0]  bkt_a_reg  [3:16];
    reg  [BKT_W-1:0]  bkt_b_reg  [3:16];
    reg               need_reg   [6:16];
    reg  [CTX_W-1:0]  ctx_reg    [3:6];

    // Key and bucket equality with the older operations, bit d-1 for d ahead
    reg  [NEAR-1:0]   key_eq_reg   [5:14];
    reg  [NEAR-1:0]   bkt_a_eq_reg [5:14];
    reg  [NEAR-1:0]   bkt_b_eq_reg [5:14];

    // Equality with the operation that writes while this one is at L4 and L5
    reg               key_eq13_reg;
    reg               bkt_a_eq13_reg;
    reg               bkt_b_eq13_reg;
    reg               key_eq12_reg;
    reg               bkt_a_eq12_reg;
    reg               bkt_b_eq12_reg;

    // Bucket equality with the write stage while this one is at L3
    reg               bkt_a_eq14_reg;
    reg               bkt_b_eq14_reg;

    wire              need_sel;
    wire              in_lookup = in_valid && !in_ctx[`STL_CTX_SCAN];
    wire [FP_W-1:0]   in_fp     = in_ctx[`STL_CTX_FP];
    // Bucket indices use the low BKT_W bits of their context fields
    // verilator lint_off UNUSEDSIGNAL
    wire [`STL_BKT_MAX_W-1:0] in_bkt_a_field = in_ctx[`STL_CTX_BKT_A];
    wire [`STL_BKT_MAX_W-1:0] in_bkt_b_field = in_ctx[`STL_CTX_BKT_B];
    // verilator lint_on UNUSEDSIGNAL
    wire [BKT_W-1:0]  in_bkt_a  = in_bkt_a_field[BKT_W-1:0];
    wire [BKT_W-1:0]  in_bkt_b  = in_bkt_b_field[BKT_W-1:0];

    integer stage;
    integer distance;

    always @(posedge clk) begin
        if (rst) begin
            for (stage = 3; stage <= 16; stage = stage + 1) begin
                valid_reg[stage]  <= 1'b0;
                scan_reg[stage]   <= 1'b0;
                rst_reg[stage]    <= 1'b0;
                active_reg[stage] <= 1'b0;
            end
            for (stage = 6; stage <= 16; stage = stage + 1) begin
                need_reg[stage] <= 1'b0;
            end
        end else begin
            valid_reg[3]  <= in_valid;
            scan_reg[3]   <= in_valid && in_ctx[`STL_CTX_SCAN];
            rst_reg[3]    <= in_lookup && in_ctx[`STL_CTX_RST];
            active_reg[3] <= in_lookup && in_ctx[`STL_CTX_PVALID];
            for (stage = 4; stage <= 16; stage = stage + 1) begin
                valid_reg[stage]  <= valid_reg[stage-1];
                scan_reg[stage]   <= scan_reg[stage-1];
                rst_reg[stage]    <= rst_reg[stage-1];
                active_reg[stage] <= active_reg[stage-1];
            end
            need_reg[6] <= need_sel;
            for (stage = 7; stage <= 16; stage = stage + 1) begin
                need_reg[stage] <= need_reg[stage-1];
            end
        end
    end

    // Keys, buckets, views and the equality chains load every clock. An
    // enable on them would fan out to a thousand flops per stage, and every
    // reader already qualifies them by the stage's valid bit.
    always @(posedge clk) begin
        fp_reg[3]    <= in_fp;
        bkt_a_reg[3] <= in_bkt_a;
        bkt_b_reg[3] <= in_bkt_b;
        for (stage = 4; stage <= 16; stage = stage + 1) begin
            fp_reg[stage]    <= fp_reg[stage-1];
            bkt_a_reg[stage] <= bkt_a_reg[stage-1];
            bkt_b_reg[stage] <= bkt_b_reg[stage-1];
        end
    end

    always @(posedge clk) begin
        if (in_valid) begin
            ctx_reg[3] <= in_ctx;
        end
        for (stage = 4; stage <= 6; stage = stage + 1) begin
            if (valid_reg[stage-1]) begin
                ctx_reg[stage] <= ctx_reg[stage-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Equality with older operations
    // ------------------------------------------------------------------------
    // Each stage merges the write of the operation in the selector's last
    // stage. That operation sits one stage earlier, at 15, when the
    // comparison is made, so the merge itself needs no wide compare.
    always @(posedge clk) begin
        if (in_valid) begin
            key_eq13_reg   <= valid_reg[15] && (in_fp == fp_reg[15]);
            bkt_a_eq13_reg <= valid_reg[15] && (in_bkt_a == bkt_a_reg[15]);
            bkt_b_eq13_reg <= valid_reg[15] && (in_bkt_b == bkt_b_reg[15]);
            bkt_a_eq14_reg <= valid_reg[16] && (in_bkt_a == bkt_a_reg[16]);
            bkt_b_eq14_reg <= valid_reg[16] && (in_bkt_b == bkt_b_reg[16]);
        end
        if (valid_reg[3]) begin
            key_eq12_reg   <= valid_reg[15] && (fp_reg[3] == fp_reg[15]);
            bkt_a_eq12_reg <= valid_reg[15] && (bkt_a_reg[3] == bkt_a_reg[15]);
            bkt_b_eq12_reg <= valid_reg[15] && (bkt_b_reg[3] == bkt_b_reg[15]);
        end
        if (valid_reg[4]) begin
            for (distance = 1; distance <= NEAR; distance = distance + 1) begin
                key_eq_reg[5][distance-1]   <= valid_reg[4+distance] &&
                                               (fp_reg[4] == fp_reg[4+distance]);
                bkt_a_eq_reg[5][distance-1] <= valid_reg[4+distance] &&
                                               (bkt_a_reg[4] == bkt_a_reg[4+distance]);
                bkt_b_eq_reg[5][distance-1] <= valid_reg[4+distance] &&
                                               (bkt_b_reg[4] == bkt_b_reg[4+distance]);
            end
        end
        for (stage = 6; stage <= 14; stage = stage + 1) begin
            key_eq_reg[stage]   <= key_eq_reg[stage-1];
            bkt_a_eq_reg[stage] <= bkt_a_eq_reg[stage-1];
            bkt_b_eq_reg[stage] <= bkt_b_eq_reg[stage-1];
        end
    end

    // ------------------------------------------------------------------------
    // Ways and stash
    // ------------------------------------------------------------------------
    wire [WAYS*ENT_W-1:0]  raw_data;
    wire [STASH*ENT_W-1:0] stash_data;
    wire [STASH-1:0]       stash_hit4;
    wire [WAYS*ENT_W-1:0]  dec_data;
    wire [WAYS-1:0]        dec_hit;
    wire [WAYS-1:0]        dec_corr;
    wire [WAYS-1:0]        dec_lost;
    wire [WAYS-1:0]        dec_stored;
    wire [WAYS*CHK_W-1:0]  dec_syndrome;

    // Observed by the power test
    // verilator lint_off UNUSEDSIGNAL
    wire                   way_write_any;
    // verilator lint_on UNUSEDSIGNAL

    stl_ftab_store #(
        .HAS_ECC (HAS_ECC),
        .BKT_W   (BKT_W)
    ) u_store (
        .clk               (clk),
        .rst               (rst),
        .init_done         (ftab_init_done),
        .rd_valid          (in_ram_valid),
        .rd_bkt_a          (in_bkt_a),
        .rd_bkt_b          (in_bkt_b),
        .stash_fp          (fp_reg[3]),
        .way_fp            (fp_reg[4]),
        .key_eq13          (key_eq13_reg),
        .bkt_a_eq13        (bkt_a_eq13_reg),
        .bkt_b_eq13        (bkt_b_eq13_reg),
        .bkt_a_eq14        (bkt_a_eq14_reg),
        .bkt_b_eq14        (bkt_b_eq14_reg),
        .ecc_inject_arm    (ecc_inject_arm),
        .ecc_inject_bit_a  (ecc_inject_bit_a),
        .ecc_inject_bit_b  (ecc_inject_bit_b),
        .ecc_inject_double (ecc_inject_double),
        .ecc_inject_done   (ecc_inject_done),
        .inject_corr       (view_inject_corr),
        .inject_lost       (view_inject_lost),
        .inject_stored     (view_inject_stored),
        .inject_syndrome   (view_inject_syndrome),
        .wb_bkt_a          (wb_bkt_a),
        .wb_bkt_b          (wb_bkt_b),
        .wb_new            (wb_new),
        .wb_entry          (wb_entry),
        .wb_new_flow       (wb_new_flow),
        .wb_inv            (wb_inv),
        .wb_restamp        (wb_restamp),
        .wb_scrub          (wb_scrub),
        .wb_scrub_data     (wb_scrub_data),
        .way_write_any     (way_write_any),
        .raw_data          (raw_data),
        .stash_data        (stash_data),
        .stash_hit         (stash_hit4),
        .dec_data          (dec_data),
        .dec_hit           (dec_hit),
        .dec_corr          (dec_corr),
        .dec_lost          (dec_lost),
        .dec_stored        (dec_stored),
        .dec_syndrome      (dec_syndrome)
    );

    assign view_stash = stash_data;

    // ------------------------------------------------------------------------
    // L5 to L14: writes merged into the view
    // ------------------------------------------------------------------------
    // View registers, stage 5 to 14
    reg [WAYS*ENT_W-1:0] view_data_reg     [5:14];
    reg [WAYS-1:0]       view_hit_reg      [5:14];
    reg [WAYS-1:0]       view_corr_reg     [5:14];
    reg [WAYS-1:0]       view_lost_reg     [5:14];
    reg [WAYS-1:0]       view_stored_reg   [5:14];
    reg [WAYS*CHK_W-1:0] view_syndrome_reg [5:14];

    wire [WAYS*ENT_W-1:0] merge_data     [5:14];
    wire [WAYS-1:0]       merge_hit      [5:14];
    wire [WAYS-1:0]       merge_corr     [5:14];
    wire [WAYS-1:0]       merge_lost     [5:14];
    wire [WAYS-1:0]       merge_stored   [5:14];
    wire [WAYS*CHK_W-1:0] merge_syndrome [5:14];

    // Exact hits on the corrected data, formed at L6
    wire [WAYS-1:0]       exact_hit;

    genvar way;

    generate
        for (way = 0; way < WAYS; way = way + 1) begin : g_exact
            wire            data_valid = view_data_reg[5][way*ENT_W + `STL_ENT_VALID];
            wire [FP_W-1:0] data_fp    = view_data_reg[5][way*ENT_W + `STL_ENT_FP_LSB +: FP_W];

            assign exact_hit[way] = data_valid && (data_fp == fp_reg[5]);
        end
    endgenerate

    genvar merge_stage;
    generate
        for (merge_stage = 5; merge_stage <= 14; merge_stage = merge_stage + 1) begin : g_merge
            wire [WAYS*ENT_W-1:0] in_data;
            wire [WAYS-1:0]       in_hit;
            wire [WAYS-1:0]       in_corr;
            wire [WAYS-1:0]       in_lost;
            wire [WAYS-1:0]       in_stored;
            wire [WAYS*CHK_W-1:0] in_syndrome;
            wire                  key_eq;
            wire                  bkt_a_eq;
            wire                  bkt_b_eq;

            if (merge_stage == 5) begin : g_first
                assign in_data     = dec_data;
                assign in_hit      = dec_hit;
                assign in_corr     = dec_corr;
                assign in_lost     = dec_lost;
                assign in_stored   = dec_stored;
                assign in_syndrome = dec_syndrome;
                assign key_eq      = key_eq12_reg;
                assign bkt_a_eq    = bkt_a_eq12_reg;
                assign bkt_b_eq    = bkt_b_eq12_reg;
            end else begin : g_next
                assign in_data     = view_data_reg[merge_stage-1];
                assign in_hit      = (merge_stage == 6) ? exact_hit : view_hit_reg[merge_stage-1];
                assign in_corr     = view_corr_reg[merge_stage-1];
                assign in_lost     = view_lost_reg[merge_stage-1];
                assign in_stored   = view_stored_reg[merge_stage-1];
                assign in_syndrome = view_syndrome_reg[merge_stage-1];
                assign key_eq      = key_eq_reg[merge_stage-1][16-merge_stage];
                assign bkt_a_eq    = bkt_a_eq_reg[merge_stage-1][16-merge_stage];
                assign bkt_b_eq    = bkt_b_eq_reg[merge_stage-1][16-merge_stage];
            end

            stl_ftab_merge u_merge (
                .in_data        (in_data),
                .in_hit         (in_hit),
                .in_corr        (in_corr),
                .in_lost        (in_lost),
                .in_stored      (in_stored),
                .in_syndrome    (in_syndrome),
                .key_eq         (key_eq),
                .bkt_a_eq       (bkt_a_eq),
                .bkt_b_eq       (bkt_b_eq),
                .wb_new         (wb_new[WAYS-1:0]),
                .wb_entry       (wb_entry),
                .wb_inject_corr (view_inject_corr),
                .wb_inject_lost (view_inject_lost),
                .wb_inject_stored (view_inject_stored),
                .wb_syndrome    (view_inject_syndrome),
                .wb_inv         (wb_inv[WAYS-1:0]),
                .wb_scrub       (wb_scrub),
                .wb_scrub_data  (wb_scrub_data),
                .out_data       (merge_data[merge_stage]),
                .out_hit        (merge_hit[merge_stage]),
                .out_corr       (merge_corr[merge_stage]),
                .out_lost       (merge_lost[merge_stage]),
                .out_stored     (merge_stored[merge_stage]),
                .out_syndrome   (merge_syndrome[merge_stage])
            );

            always @(posedge clk) begin
                view_data_reg[merge_stage]     <= merge_data[merge_stage];
                view_hit_reg[merge_stage]      <= merge_hit[merge_stage];
                view_corr_reg[merge_stage]     <= merge_corr[merge_stage];
                view_lost_reg[merge_stage]     <= merge_lost[merge_stage];
                view_stored_reg[merge_stage]   <= merge_stored[merge_stage];
                view_syndrome_reg[merge_stage] <= merge_syndrome[merge_stage];
            end
        end
    endgenerate

    // Early hit, its member and its flowlet state for the hazard check
    reg  [STASH-1:0]   stash_hit5_reg;
    reg  [SLOT_F-1:0]  early_member_reg;
    reg                early_hit_reg;
    reg                early_twice_reg;
    reg                ecc_any_reg;
    reg                early_mark_reg;
    reg  [FTICK_W-1:0] early_flowlet_age_reg;
    reg  [TICK_W-2:0]  early_coarse_high_reg;

    reg  [STASH-1:0]   stash_hit5;
    reg  [SLOT_F-1:0]  early_member;
    reg                early_mark;
    reg  [FTICK_W-1:0] early_flowlet_age;
    reg  [TICK_W-1:0]  early_coarse_age;
    // Only the member and flowlet fields of a source entry are read
    // verilator lint_off UNUSEDSIGNAL
    reg  [ENT_W-1:0]   early_source;
    // verilator lint_on UNUSEDSIGNAL

    wire [TICK_W-1:0]  tick4  = ctx_reg[4][`STL_CTX_TICK];
    wire [FTICK_W-1:0] ftick4 = ctx_reg[4][`STL_CTX_FTICK];

    integer way_index;
    integer entry;

    // A key held at two or more locations always starts the sampler, because
    // the selector decides on the first of them, which the OR of the fields
    // here does not show
    wire [`STL_LOC_N-1:0] early_hits  = {stash_hit5, merge_hit[5]};
    wire                  early_twice = (early_hits & (early_hits - {{(`STL_LOC_N-1){1'b0}}, 1'b1})) !=
                                        {`STL_LOC_N{1'b0}};

    // Both ages are taken per location, beside the key compare, so that only
    // the compare against the gap is left for L6.
    always @(*) begin
        early_member      = {SLOT_F{1'b0}};
        early_mark        = 1'b0;
        early_flowlet_age = {FTICK_W{1'b0}};
        early_coarse_age  = {TICK_W{1'b0}};
        for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
            // A way that the scan op twelve ahead scrubs reads as corrected,
            // so its fields come from the scrub data and not the raw word
            early_source = raw_data[way_index*ENT_W +: ENT_W];
            if ((way_index < `STL_LOC_B_LSB) ? bkt_a_eq12_reg : bkt_b_eq12_reg) begin
                if (wb_new[way_index]) begin
                    early_source = wb_entry;
                end else if (wb_scrub[way_index]) begin
                    early_source = wb_scrub_data[way_index*ENT_W +: ENT_W];
                end
            end
            if (merge_hit[5][way_index]) begin
                early_member      = early_member | early_source[`STL_ENT_SLOT];
                early_mark        = early_mark | early_source[`STL_ENT_MARK];
                early_flowlet_age = early_flowlet_age | (ftick4 - early_source[`STL_ENT_FSTAMP]);
                early_coarse_age  = early_coarse_age | (tick4 - early_source[`STL_ENT_TICK]);
            end
        end
        // A restamped stash entry keeps its key and its hit
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            stash_hit5[entry] = stash_hit4[entry];
            if (wb_new[`STL_LOC_STASH_LSB+entry] && !wb_restamp) begin
                stash_hit5[entry] = key_eq12_reg;
            end else if (wb_inv[`STL_LOC_STASH_LSB+entry]) begin
                stash_hit5[entry] = 1'b0;
            end
            early_source = wb_new[`STL_LOC_STASH_LSB+entry] ? wb_entry : stash_data[entry*ENT_W +: ENT_W];
            if (stash_hit5[entry]) begin
                early_member      = early_member | early_source[`STL_ENT_SLOT];
                early_mark        = early_mark | early_source[`STL_ENT_MARK];
                early_flowlet_age = early_flowlet_age | (ftick4 - early_source[`STL_ENT_FSTAMP]);
                early_coarse_age  = early_coarse_age | (tick4 - early_source[`STL_ENT_TICK]);
            end
        end
    end

    always @(posedge clk) begin
        if (valid_reg[4]) begin
            stash_hit5_reg        <= stash_hit5;
            early_member_reg      <= early_member;
            early_hit_reg         <= (|merge_hit[5]) || (|stash_hit5);
            early_twice_reg       <= early_twice;
            ecc_any_reg           <= (|merge_corr[5]) || (|merge_lost[5]);
            early_mark_reg        <= early_mark;
            early_flowlet_age_reg <= early_flowlet_age;
            early_coarse_high_reg <= early_coarse_age[TICK_W-1:1];
        end
    end

    // ------------------------------------------------------------------------
    // L6: member check and early hazard check
    // ------------------------------------------------------------------------
    wire              parity5   = (ctx_reg[5][`STL_CTX_EPOCH] & 8'd1) != 8'd0;
    wire [SLOT_F-1:0] base      = ctx_reg[5][`STL_CTX_BASE];
    wire [3:0]        size_log  = ctx_reg[5][`STL_CTX_SIZE_LOG];
    wire [SLOT_F-1:0] range_mask = {SLOT_F{1'b1}} << size_log;
    wire              in_range  = (((early_member_reg ^ base) & range_mask) == {SLOT_F{1'b0}});
    wire              keep      = parity5 ?
                                  keep_map1[early_member_reg[SLOT_W-1:0]] :
                                  keep_map0[early_member_reg[SLOT_W-1:0]];

    // Flowlet boundary of a marked early hit
    wire [GAP_W-1:0]  gap5      = ctx_reg[5][`STL_CTX_GAP];
    wire              flowlet5  = (gap5 != {GAP_W{1'b0}}) &&
                                  !ctx_reg[5][`STL_CTX_FIN] && !ctx_reg[5][`STL_CTX_RST];
    wire              boundary  = (early_flowlet_age_reg > {{(FTICK_W-GAP_W){1'b0}}, gap5}) ||
                                  (early_coarse_high_reg != {(TICK_W-1){1'b0}});
    wire              new_flowlet = flowlet5 && early_mark_reg && boundary;

    // In a flowlet pool every older lookup of the key is a hazard. One that
    // keeps its member still rewrites the stamps and can set the mark, and
    // with a short flowlet tick period this lookup can then meet a boundary
    // that the early view did not show.
    reg [STASH-1:0] scan_entry;
    reg             hazard;

    always @(*) begin
        hazard = 1'b0;
        for (distance = 1; distance <= NEAR; distance = distance + 1) begin
            scan_entry = {{(STASH-1){1'b0}}, 1'b1} << bkt_a_reg[5+distance][`STL_STASH_W-1:0];
            if (valid_reg[5+distance]) begin
                if (active_reg[5+distance] && key_eq_reg[5][distance-1] &&
                    (rst_reg[5+distance] || need_reg[5+distance] || flowlet5)) begin
                    hazard = 1'b1;
                end
                if (active_reg[5+distance] && need_reg[5+distance] &&
                    (bkt_a_eq_reg[5][distance-1] || bkt_b_eq_reg[5][distance-1])) begin
                    hazard = 1'b1;
                end
                if (scan_reg[5+distance] &&
                    (bkt_a_eq_reg[5][distance-1] || bkt_b_eq_reg[5][distance-1] ||
                     (|(stash_hit5_reg & scan_entry)))) begin
                    hazard = 1'b1;
                end
            end
        end
    end

    assign need_sel = active_reg[5] &&
                    (!early_hit_reg || early_twice_reg || !keep || !in_range || ecc_any_reg || hazard ||
                     new_flowlet);

    assign out_valid    = valid_reg[6];
    assign out_ctx      = ctx_reg[6];
    assign out_need_sel = need_reg[6];

    // ------------------------------------------------------------------------
    // View to the selector at L14
    // ------------------------------------------------------------------------
    assign view_way_data     = view_data_reg[14];
    assign view_way_hit      = view_hit_reg[14];
    assign view_way_corr     = view_corr_reg[14];
    assign view_way_lost     = view_lost_reg[14];
    assign view_way_stored   = view_stored_reg[14];
    assign view_way_syndrome = view_syndrome_reg[14];
    assign view_key_eq       = key_eq_reg[14][1:0];
    assign view_bkt_a_eq     = bkt_a_eq_reg[14][1:0];
    assign view_bkt_b_eq     = bkt_b_eq_reg[14][1:0];

    // ------------------------------------------------------------------------
    // ECC reports, decided by the selector after the merge
    // ------------------------------------------------------------------------
    assign ev_valid       = wb_ecc_valid;
    assign ev_data        = wb_ecc_data;
    assign ecc_corr_count = wb_ecc_corr;

endmodule
