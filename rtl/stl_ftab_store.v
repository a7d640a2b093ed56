// ============================================================================
// stl_ftab_store.v : flow table ways and stash with SECDED
// ============================================================================
`include "stl_defs.vh"

module stl_ftab_store #(
    parameter HAS_ECC = `STL_DEF_HAS_ECC,
    parameter BKT_W   = `STL_DEF_BKT_W
) (
    input  wire                                      clk,
    input  wire                                      rst,
    output wire                                      init_done,

    // Read at L2, keys at L3 and L4
    input  wire [`STL_LOC_WAYS-1:0]                  rd_valid,
    input  wire [BKT_W-1:0]                          rd_bkt_a,
    input  wire [BKT_W-1:0]                          rd_bkt_b,
    input  wire [`STL_FP_W-1:0]                      stash_fp,
    input  wire [`STL_FP_W-1:0]                      way_fp,

    // Equality at L3 with the writes thirteen and fourteen ahead
    input  wire                                      key_eq13,
    input  wire                                      bkt_a_eq13,
    input  wire                                      bkt_b_eq13,
    input  wire                                      bkt_a_eq14,
    input  wire                                      bkt_b_eq14,

    input  wire                                      ecc_inject_arm,
    input  wire [6:0]                                ecc_inject_bit_a,
    input  wire [6:0]                                ecc_inject_bit_b,
    input  wire                                      ecc_inject_double,
    output wire                                      ecc_inject_done,
    output wire                                      inject_corr,
    output wire                                      inject_lost,
    output wire                                      inject_stored,
    output wire [`STL_ENT_CHECK_W-1:0]               inject_syndrome,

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
    output wire                                      way_write_any,

    // Stored words at L4
    output wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       raw_data,
    output wire [`STL_STASH*`STL_ENT_W-1:0]          stash_data,
    output wire [`STL_STASH-1:0]                     stash_hit,

    // Checked words at L5
    output wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       dec_data,
    output wire [`STL_LOC_WAYS-1:0]                  dec_hit,
    output wire [`STL_LOC_WAYS-1:0]                  dec_corr,
    output wire [`STL_LOC_WAYS-1:0]                  dec_lost,
    output wire [`STL_LOC_WAYS-1:0]                  dec_stored,
    output wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] dec_syndrome
);

    localparam WAYS   = `STL_LOC_WAYS;
    localparam STASH  = `STL_STASH;
    localparam ENT_W  = `STL_ENT_W;
    localparam CHK_W  = `STL_ENT_CHECK_W;
    localparam CODE_W = (HAS_ECC != 0) ? ENT_W + CHK_W : ENT_W;
    localparam FP_W   = `STL_FP_W;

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

    assign init_done = init_done_reg;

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
    wire                   inject_double;

    assign inject_fire   = init_done_reg && ecc_inject_arm && !inject_used_reg &&
                           wb_new_flow && (|wb_new[WAYS-1:0]);
    assign inject_double = ecc_inject_double && (ecc_inject_bit_a != ecc_inject_bit_b);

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
    assign ecc_inject_done = inject_done_reg;
    assign inject_corr     = (HAS_ECC != 0) && inject_fire && !inject_double;
    assign inject_lost     = (HAS_ECC != 0) && inject_fire && inject_double;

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

            assign inject_syndrome = inject_fire ? mask_syndrome : {CHK_W{1'b0}};

            // The injection can invert the valid bit itself, so the bypassed
            // copy takes the bit as the RAM will return it
            assign inject_stored = inject_lost && (wb_entry[`STL_ENT_VALID] ^ mask[`STL_ENT_VALID]);
        end else begin : g_plain_syndrome
            assign inject_syndrome = {CHK_W{1'b0}};
            assign inject_stored   = 1'b0;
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
                .rd_en   (rd_valid[way]),
                .rd_addr ((way < `STL_LOC_B_LSB) ? rd_bkt_a : rd_bkt_b),
                .rd_data (way_rd_data[way*CODE_W +: CODE_W])
            );
        end
    endgenerate

    assign way_write_any = |ram_wr_en;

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
        for (stash_index = 0; stash_index < STASH; stash_index = stash_index + 1) begin : g_stash_data
            assign stash_data[stash_index*ENT_W +: ENT_W] = stash_reg[stash_index];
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

    // A restamp keeps the key of its stash entry, so the match on the stored
    // key stands through it
    always @(*) begin
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            stash_match[entry] = stash_reg[entry][`STL_ENT_VALID] &&
                                 (stash_reg[entry][`STL_ENT_FP] == stash_fp);
            if (wb_new[`STL_LOC_STASH_LSB+entry] && !wb_restamp) begin
                stash_match[entry] = key_eq13;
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
                ((way_index < `STL_LOC_B_LSB) ? bkt_a_eq13 : bkt_b_eq13)) begin
                code_reg[way_index] <= way_code[way_index*CODE_W +: CODE_W];
            end else if (write_way_reg[way_index] &&
                         ((way_index < `STL_LOC_B_LSB) ? bkt_a_eq14 : bkt_b_eq14)) begin
                code_reg[way_index] <= write_code_reg[way_index*CODE_W +: CODE_W];
            end else begin
                code_reg[way_index] <= way_rd_data[way_index*CODE_W +: CODE_W];
            end
        end
    end

    assign stash_hit = stash_hit4_reg;

    // ------------------------------------------------------------------------
    // L5: SECDED check
    // ------------------------------------------------------------------------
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
            assign dec_hit[way] = raw_valid && (raw_fp == way_fp);

            assign raw_data[way*ENT_W +: ENT_W] = code_reg[way][ENT_W-1:0];
        end
    endgenerate

endmodule
