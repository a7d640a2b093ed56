// ============================================================================
// stl_out_gcnt.v : global saturating counters
// ============================================================================
`include "stl_defs.vh"

module stl_out_gcnt (
    input  wire                            clk,
    input  wire                            rst,

    input  wire                            inserted,
    input  wire [3:0]                      aged,
    input  wire [3:0]                      closed,
    input  wire                            reset_deleted,
    input  wire                            evicted,
    input  wire [3:0]                      ecc_lost,
    input  wire [3:0]                      ecc_corr,
    input  wire [3:0]                      purged,
    input  wire                            sync_added,
    input  wire                            sync_removed,
    input  wire                            tel_accept,
    input  wire                            tel_old,
    input  wire                            tel_unmapped,
    input  wire                            tel_kind,
    input  wire [2:0]                      event_drop,
    input  wire                            lookup,
    input  wire                            decision,
    input  wire                            scan,

    output wire [`STL_GCNT*`STL_CNT_W-1:0] gcnt_flat,
    output wire [`STL_CNT_W-1:0]           kind_count
);

    localparam CNT_W = `STL_CNT_W;
    localparam INC_W = 4;

    // ------------------------------------------------------------------------
    // Input stage
    // ------------------------------------------------------------------------
    // The live step is summed here so the next stage holds a single add
    reg [`STL_GCNT*INC_W-1:0] inc_reg;
    reg signed [6:0]          live_step_reg;
    reg                       kind_inc_reg;

    wire [5:0] removed = {2'b00, aged} + {2'b00, closed} + {5'b0, reset_deleted} +
                         {5'b0, evicted} + {2'b00, ecc_lost} + {2'b00, purged} +
                         {5'b0, sync_removed};
    wire [1:0] added   = {1'b0, inserted} + {1'b0, sync_added};
    wire signed [6:0] live_step = $signed({5'd0, added}) - $signed({1'b0, removed});

    always @(posedge clk) begin
        if (rst) begin
            inc_reg       <= {(`STL_GCNT * INC_W){1'b0}};
            live_step_reg <= 7'sd0;
            kind_inc_reg  <= 1'b0;
        end else begin
            inc_reg                                   <= {(`STL_GCNT * INC_W){1'b0}};
            inc_reg[`STL_GC_INSERTED*INC_W +: INC_W]   <= {3'b0, inserted};
            inc_reg[`STL_GC_AGED*INC_W +: INC_W]       <= aged;
            inc_reg[`STL_GC_CLOSED*INC_W +: INC_W]     <= closed;
            inc_reg[`STL_GC_RESET*INC_W +: INC_W]      <= {3'b0, reset_deleted};
            inc_reg[`STL_GC_EVICTED*INC_W +: INC_W]    <= {3'b0, evicted};
            inc_reg[`STL_GC_ECC_LOST*INC_W +: INC_W]   <= ecc_lost;
            inc_reg[`STL_GC_ECC_CORR*INC_W +: INC_W]   <= ecc_corr;
            inc_reg[`STL_GC_PURGED*INC_W +: INC_W]     <= purged;
            inc_reg[`STL_GC_TEL_ACCEPT*INC_W +: INC_W] <= {3'b0, tel_accept};
            inc_reg[`STL_GC_TEL_OLD*INC_W +: INC_W]    <= {3'b0, tel_old};
            inc_reg[`STL_GC_TEL_UNMAPPED*INC_W +: INC_W] <= {3'b0, tel_unmapped};
            inc_reg[`STL_GC_EVENT_DROP*INC_W +: INC_W] <= {1'b0, event_drop};
            inc_reg[`STL_GC_LOOKUPS*INC_W +: INC_W]    <= {3'b0, lookup};
            inc_reg[`STL_GC_DECISIONS*INC_W +: INC_W]  <= {3'b0, decision};
            inc_reg[`STL_GC_SCAN_OPS*INC_W +: INC_W]   <= {3'b0, scan};
            live_step_reg                             <= live_step;
            kind_inc_reg                              <= tel_kind;
        end
    end

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    // Each counter is kept as two halves. The high half's neighbours (one
    // above and one below) are held in registers, so a carry or borrow out
    // of the low half only selects, and no stage holds more than a 16-bit add.
    localparam HALF_W = CNT_W / 2;

    wire [`STL_GCNT*CNT_W-1:0] count_flat;

    genvar index;
    generate
        for (index = 0; index < `STL_GCNT; index = index + 1) begin : g_count
            reg  [HALF_W-1:0] low_reg;
            reg  [HALF_W-1:0] high_reg;
            reg  [HALF_W:0]   high_up_reg;
            wire              high_full = high_up_reg[HALF_W];

            assign count_flat[index * CNT_W +: CNT_W] = {high_reg, low_reg};

            if (index == `STL_GC_LIVE) begin : g_live
                // Held at zero below and at all ones above
                reg  [HALF_W:0]          high_down_reg;
                wire                     high_zero = high_down_reg[HALF_W];
                wire signed [HALF_W+1:0] step      = {{(HALF_W - 5){live_step_reg[6]}}, live_step_reg};
                wire signed [HALF_W+1:0] total     = $signed({2'b00, low_reg}) + step;
                wire                     borrow    = total[HALF_W+1];
                wire                     carry     = !total[HALF_W+1] && total[HALF_W];
                wire                     unused_inc = &{1'b0, inc_reg[index * INC_W +: INC_W]};

                always @(posedge clk) begin
                    if (rst) begin
                        low_reg       <= {HALF_W{1'b0}};
                        high_reg      <= {HALF_W{1'b0}};
                        high_up_reg   <= {{HALF_W{1'b0}}, 1'b1};
                        high_down_reg <= {(HALF_W + 1){1'b1}};
                    end else if (borrow && high_zero) begin
                        low_reg       <= {HALF_W{1'b0}};
                    end else if (carry && high_full) begin
                        low_reg       <= {HALF_W{1'b1}};
                    end else begin
                        low_reg       <= total[HALF_W-1:0];
                        if (borrow) begin
                            high_reg      <= high_down_reg[HALF_W-1:0];
                            high_up_reg   <= {1'b0, high_reg};
                            high_down_reg <= high_down_reg - 1'b1;
                        end else if (carry) begin
                            high_reg      <= high_up_reg[HALF_W-1:0];
                            high_up_reg   <= high_up_reg + 1'b1;
                            high_down_reg <= {1'b0, high_reg};
                        end
                    end
                end
            end else begin : g_plain
                wire [INC_W-1:0] inc   = inc_reg[index * INC_W +: INC_W];
                wire [HALF_W:0]  total = {1'b0, low_reg} + {{(HALF_W - INC_W + 1){1'b0}}, inc};
                wire             carry = total[HALF_W];

                always @(posedge clk) begin
                    if (rst) begin
                        low_reg     <= {HALF_W{1'b0}};
                        high_reg    <= {HALF_W{1'b0}};
                        high_up_reg <= {{HALF_W{1'b0}}, 1'b1};
                    end else if (carry && high_full) begin
                        low_reg     <= {HALF_W{1'b1}};
                    end else begin
                        low_reg     <= total[HALF_W-1:0];
                        if (carry) begin
                            high_reg    <= high_up_reg[HALF_W-1:0];
                            high_up_reg <= high_up_reg + 1'b1;
                        end
                    end
                end
            end
        end
    endgenerate

    assign gcnt_flat = count_flat;

    // ------------------------------------------------------------------------
    // Dropped record kinds
    // ------------------------------------------------------------------------
    // Kept beside the indexed counters, in the same two halves
    reg  [HALF_W-1:0] kind_low_reg;
    reg  [HALF_W-1:0] kind_high_reg;
    reg  [HALF_W:0]   kind_high_up_reg;

    wire [HALF_W:0]   kind_total = {1'b0, kind_low_reg} + {{HALF_W{1'b0}}, kind_inc_reg};
    wire              kind_carry = kind_total[HALF_W];

    always @(posedge clk) begin
        if (rst) begin
            kind_low_reg     <= {HALF_W{1'b0}};
            kind_high_reg    <= {HALF_W{1'b0}};
            kind_high_up_reg <= {{HALF_W{1'b0}}, 1'b1};
        end else if (kind_carry && kind_high_up_reg[HALF_W]) begin
            kind_low_reg     <= {HALF_W{1'b1}};
        end else begin
            kind_low_reg     <= kind_total[HALF_W-1:0];
            if (kind_carry) begin
                kind_high_reg    <= kind_high_up_reg[HALF_W-1:0];
                kind_high_up_reg <= kind_high_up_reg + 1'b1;
            end
        end
    end

    assign kind_count = {kind_high_reg, kind_low_reg};

endmodule
