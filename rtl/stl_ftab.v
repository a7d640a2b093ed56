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
    output wire [`STL_ENT_CHECK_W-1:0]               view_inject_syndrome,

    // Table writes decided at L16
    input  wire [BKT_W-1:0]                          wb_bkt_a,
    input  wire [BKT_W-1:0]                          wb_bkt_b,
    input  wire [`STL_LOC_N-1:0]                     wb_new,
    input  wire [`STL_ENT_W-1:0]                     wb_entry,
    input  wire                                      wb_new_flow,
    input  wire [`STL_LOC_N-1:0]                     wb_inv,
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
    localparam CODE_W  = (HAS_ECC != 0) ? ENT_W + CHK_W : ENT_W;
    localparam FP_W    = `STL_FP_W;
    localparam SLOT_F  = `STL_SLOT_MAX_W;
    localparam CTX_W   = `STL_CTX_W;
    localparam TICK_W  = `STL_TICK_W;
    localparam FTICK_W = `STL_FTICK_W;
    localparam GAP_W   = `STL_GAP_W;

    // Older operations checked by the early hazard check, by clock distance
    localparam NEAR    = 11;

    // ------------------------------------------------------------------------
    // Initialization sweep
    // ------------------------------------------------------------------------
    reg [BKT_W-1:0] sweep_reg;
    reg             init_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            sweep_reg     <= {BKT_W{1'b0}};
            init_done_reg <= 1'b0;
        end else if (!init_done_reg) begin
            sweep_reg <= sweep_reg + 1'b1;
            if (&sweep_reg) begin
                init_done_reg <= 1'b1;
            end
        end
    end

    assign ftab_init_done = init_done_reg;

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
    // Writes of the selector's decision
    // ------------------------------------------------------------------------
    wire [WAYS-1:0]        way_write;
    wire [WAYS*CODE_W-1:0] way_code;
    wire [WAYS*CODE_W-1:0] way_rd_data;
    wire [WAYS-1:0]        ram_wr_en;

    // Write stage at L17, between the encoder and the RAM
    reg  [WAYS-1:0]        write_en_reg;
    reg  [WAYS-1:0]        write_way_reg;
    reg  [WAYS*BKT_W-1:0]  write_addr_reg;
    reg  [WAYS*CODE_W-1:0] write_code_reg;

    // Injection
    reg                    inject_used_reg;
    reg                    inject_done_reg;
    wire                   inject_fire;
    wire                   inject_lost;

    assign inject_fire = init_done_reg && ecc_inject_arm && !inject_used_reg &&
                         wb_new_flow && (|wb_new[WAYS-1:0]);
    assign inject_lost = ecc_inject_double && (ecc_inject_bit_a != ecc_inject_bit_b);

    always @(posedge clk) begin
        if (rst) begin
            inject_used_reg <= 1'b0;
            inject_done_reg <= 1'b0;
        end else begin
            inject_done_reg <= inject_fire;
            if (inject_fire) begin
                inject_used_reg <= 1'b1;
            end else if (!ecc_inject_arm) begin
                inject_used_reg <= 1'b0;
            end
        end
    end

    // Without SECDED the arm is only cleared, since there is no check to trip
    assign ecc_inject_done  = inject_done_reg;
    assign view_inject_corr = (HAS_ECC != 0) && inject_fire && !inject_lost;
    assign view_inject_lost = (HAS_ECC != 0) && inject_fire && inject_lost;

    // Syndrome of the injected write
    generate
        if (HAS_ECC != 0) begin : g_inject_syndrome
            // A clean word has syndrome zero, so the word with the mask
            // applied has the syndrome of the mask alone.
            wire [CODE_W-1:0] mask =
                ({{(CODE_W-1){1'b0}}, 1'b1} << ecc_inject_bit_a) |
                ({{(CODE_W-1){1'b0}}, ecc_inject_double} << ecc_inject_bit_b);
            wire [CHK_W-1:0]  mask_syndrome;
            // verilator lint_off UNUSEDSIGNAL
            wire [ENT_W-1:0]  mask_data;
            wire              mask_corrected;
            wire              mask_uncorrectable;
            // verilator lint_on UNUSEDSIGNAL

            stl_secded_dec #(
                .DATA_W  (ENT_W),
                .CHECK_W (CHK_W)
            ) u_mask_dec (
                .code          (mask),
                .data          (mask_data),
                .syndrome      (mask_syndrome),
                .corrected     (mask_corrected),
                .uncorrectable (mask_uncorrectable)
            );

            assign view_inject_syndrome = inject_fire ? mask_syndrome : {CHK_W{1'b0}};
        end else begin : g_plain_syndrome
            assign view_inject_syndrome = {CHK_W{1'b0}};
        end
    endgenerate

    genvar way;
    generate
        for (way = 0; way < WAYS; way = way + 1) begin : g_way
            wire [ENT_W-1:0]  wr_entry;
            wire [CODE_W-1:0] clean;
            wire [BKT_W-1:0]  wr_addr;

            assign way_write[way] = wb_new[way] || wb_inv[way] || wb_scrub[way];
            assign wr_entry = wb_new[way] ? wb_entry :
                           wb_inv[way] ? {ENT_W{1'b0}} :
                           wb_scrub_data[way*ENT_W +: ENT_W];

            if (HAS_ECC != 0) begin : g_ecc
                wire [CODE_W-1:0] inject_mask =
                    ({{(CODE_W-1){1'b0}}, 1'b1} << ecc_inject_bit_a) |
                    ({{(CODE_W-1){1'b0}}, ecc_inject_double} << ecc_inject_bit_b);

                stl_secded_enc #(
                    .DATA_W  (ENT_W),
                    .CHECK_W (CHK_W)
                ) u_enc (
                    .data (wr_entry),
                    .code (clean)
                );
                assign way_code[way*CODE_W +: CODE_W] =
                    (inject_fire && wb_new[way]) ? (clean ^ inject_mask) : clean;
            end else begin : g_plain
                assign clean = wr_entry;
                assign way_code[way*CODE_W +: CODE_W] = clean;
            end

            assign ram_wr_en[way] = !init_done_reg || way_write[way];
            assign wr_addr = !init_done_reg ? sweep_reg :
                             (way < `STL_LOC_B_LSB) ? wb_bkt_a : wb_bkt_b;

            always @(posedge clk) begin
                if (rst) begin
                    write_en_reg[way]  <= 1'b0;
                    write_way_reg[way] <= 1'b0;
                end else begin
                    write_en_reg[way]  <= ram_wr_en[way];
                    write_way_reg[way] <= init_done_reg && way_write[way];
                end
            end

            always @(posedge clk) begin
                if (ram_wr_en[way]) begin
                    write_addr_reg[way*BKT_W +: BKT_W]   <= wr_addr;
                    write_code_reg[way*CODE_W +: CODE_W] <= way_write[way] ?
                        way_code[way*CODE_W +: CODE_W] : {CODE_W{1'b0}};
                end
            end

            stl_ram_1r1w #(
                .WIDTH  (CODE_W),
                .ADDR_W (BKT_W)
            ) u_way_ram (
                .clk     (clk),
                .wr_en   (write_en_reg[way]),
                .wr_addr (write_addr_reg[way*BKT_W +: BKT_W]),
                .wr_data (write_code_reg[way*CODE_W +: CODE_W]),
                .rd_en   (in_ram_valid[way]),
                .rd_addr ((way < `STL_LOC_B_LSB) ? in_bkt_a : in_bkt_b),
                .rd_data (way_rd_data[way*CODE_W +: CODE_W])
            );
        end
    endgenerate

    // Observed by the power test
    // verilator lint_off UNUSEDSIGNAL
    wire way_write_any = |ram_wr_en;
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Stash
    // ------------------------------------------------------------------------
    reg [ENT_W-1:0] stash_reg [0:STASH-1];

    integer entry;
    always @(posedge clk) begin
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            if (rst) begin
                stash_reg[entry] <= {ENT_W{1'b0}};
            end else if (wb_new[`STL_LOC_STASH_LSB+entry]) begin
                stash_reg[entry] <= wb_entry;
            end else if (wb_inv[`STL_LOC_STASH_LSB+entry]) begin
                stash_reg[entry] <= {ENT_W{1'b0}};
            end
        end
    end

    genvar stash_index;
    generate
        for (stash_index = 0; stash_index < STASH; stash_index = stash_index + 1) begin : g_stash_view
            assign view_stash[stash_index*ENT_W +: ENT_W] = stash_reg[stash_index];
        end
    endgenerate

    // ------------------------------------------------------------------------
    // L4: read data with the writes of thirteen and fourteen ahead
    // ------------------------------------------------------------------------
    // The RAM returns the new word for a read in the clock of its write, so
    // only the two writes after the read need a bypass. The one thirteen
    // ahead is still being encoded and wins over the registered one.
    reg  [CODE_W-1:0] code_reg [0:WAYS-1];
    reg  [STASH-1:0]  stash_hit4_reg;
    reg  [STASH-1:0]  stash_match;

    always @(*) begin
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            stash_match[entry] = stash_reg[entry][`STL_ENT_VALID] &&
                                 (stash_reg[entry][`STL_ENT_FP] == fp_reg[3]);
            if (wb_new[`STL_LOC_STASH_LSB+entry]) begin
                stash_match[entry] = key_eq13_reg;
            end else if (wb_inv[`STL_LOC_STASH_LSB+entry]) begin
                stash_match[entry] = 1'b0;
            end
        end
    end

    integer way_index;
    always @(posedge clk) begin
        stash_hit4_reg <= stash_match;
        for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
            if (way_write[way_index] &&
                ((way_index < `STL_LOC_B_LSB) ? bkt_a_eq13_reg : bkt_b_eq13_reg)) begin
                code_reg[way_index] <= way_code[way_index*CODE_W +: CODE_W];
            end else if (write_way_reg[way_index] &&
                         ((way_index < `STL_LOC_B_LSB) ? bkt_a_eq14_reg : bkt_b_eq14_reg)) begin
                code_reg[way_index] <= write_code_reg[way_index*CODE_W +: CODE_W];
            end else begin
                code_reg[way_index] <= way_rd_data[way_index*CODE_W +: CODE_W];
            end
        end
    end

    // ------------------------------------------------------------------------
    // L5: SECDED and the write of twelve ahead
    // ------------------------------------------------------------------------
    wire [WAYS*ENT_W-1:0] dec_data;
    wire [WAYS-1:0]       dec_hit;
    wire [WAYS-1:0]       dec_corr;
    wire [WAYS-1:0]       dec_lost;
    wire [WAYS-1:0]       dec_stored;
    wire [WAYS*CHK_W-1:0] dec_syndrome;

    generate
        for (way = 0; way < WAYS; way = way + 1) begin : g_dec
            wire [ENT_W-1:0]  data;
            wire              raw_valid = code_reg[way][`STL_ENT_VALID];
            wire [FP_W-1:0]   raw_fp    = code_reg[way][`STL_ENT_FP];

            if (HAS_ECC != 0) begin : g_ecc
                wire [CHK_W-1:0] syndrome;
                wire             corrected;
                wire             uncorrectable;

                stl_secded_dec #(
                    .DATA_W  (ENT_W),
                    .CHECK_W (CHK_W)
                ) u_dec (
                    .code          (code_reg[way]),
                    .data          (data),
                    .syndrome      (syndrome),
                    .corrected     (corrected),
                    .uncorrectable (uncorrectable)
                );

                assign dec_corr[way]                    = corrected;
                assign dec_lost[way]                    = uncorrectable;
                assign dec_syndrome[way*CHK_W +: CHK_W] = syndrome;
            end else begin : g_plain
                assign data                             = code_reg[way][ENT_W-1:0];
                assign dec_corr[way]                    = 1'b0;
                assign dec_lost[way]                    = 1'b0;
                assign dec_syndrome[way*CHK_W +: CHK_W] = {CHK_W{1'b0}};
            end

            // A lost way reads as empty, and only its stored valid bit is kept
            wire [ENT_W-1:0] data_empty = data & ~({{(ENT_W-1){1'b0}}, 1'b1} << `STL_ENT_VALID);

            assign dec_data[way*ENT_W +: ENT_W] = dec_lost[way] ? data_empty : data;
            assign dec_stored[way] = dec_lost[way] && raw_valid;

            // The early hit uses the stored fingerprint, and any ECC error
            // sends the lookup through selection instead.
            assign dec_hit[way] = raw_valid && (raw_fp == fp_reg[4]);
        end
    endgenerate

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
            early_source = code_reg[way_index][ENT_W-1:0];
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
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            stash_hit5[entry] = stash_hit4_reg[entry];
            if (wb_new[`STL_LOC_STASH_LSB+entry]) begin
                stash_hit5[entry] = key_eq12_reg;
            end else if (wb_inv[`STL_LOC_STASH_LSB+entry]) begin
                stash_hit5[entry] = 1'b0;
            end
            early_source = wb_new[`STL_LOC_STASH_LSB+entry] ? wb_entry : stash_reg[entry];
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
                    (!early_hit_reg || !keep || !in_range || ecc_any_reg || hazard || new_flowlet);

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
