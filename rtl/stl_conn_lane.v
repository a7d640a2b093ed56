// ============================================================================
// stl_conn_lane.v : one count update of the live count store
// ============================================================================
`include "stl_defs.vh"

// An operation of time P reads its rows at edge P + 1 and ends at edge P + 4.
// Updates of times P - WINDOW + 1 to P are not in the rows it reads, so it
// adds those of its slot from the update history it is given.
module stl_conn_lane #(
    parameter SLOT_W   = 12,
    parameter CNT_W    = `STL_CONN_CNT_W,
    parameter LIM_W    = `STL_CONN_LIM_W,
    parameter OWN_BANK = 3,
    parameter WINDOW   = 3
) (
    input  wire                                clk,
    input  wire                                rst,

    // Operation, in its first clock
    input  wire                                op_valid,
    input  wire [SLOT_W-1:0]                   op_slot,
    input  wire [1:0]                          op_source,
    input  wire [3*WINDOW-1:0]                 upd_valid,
    input  wire [3*WINDOW*SLOT_W-1:0]          upd_slot,
    input  wire [WINDOW-1:0]                   clear_valid,
    input  wire [WINDOW*SLOT_W-1:0]            clear_slot,

    // Rows of the slot's pair, in the second clock
    input  wire [6*CNT_W-1:0]                  count_row,
    input  wire [4*LIM_W-1:0]                  limit_row,

    // Stage of the slot, in the third clock
    output wire [SLOT_W-1:0]                   stage_slot,
    input  wire [`STL_CONN_STAGE_W-1:0]        stage,

    // Results, in the fourth clock
    output wire                                done_valid,
    output wire [SLOT_W-1:0]                   done_slot,
    output wire [CNT_W-1:0]                    done_count,
    output wire [`STL_CONN_STAGE_W-1:0]        done_stage,
    output wire [LIM_W-1:0]                    done_limit0,
    output wire [LIM_W-1:0]                    done_limit1,
    output wire                                done_full0,
    output wire                                done_full1,

    // Own bank and source writes, in the fourth clock
    output wire                                bank_wr_en,
    output wire [SLOT_W-2:0]                   bank_wr_row,
    output wire [2*CNT_W-1:0]                  bank_wr_data,
    output wire                                source_wr_en
);

    localparam ROW_W   = SLOT_W - 1;
    localparam CORR_W  = 5;
    localparam WRITER  = (OWN_BANK < 3) ? 1 : 0;

    // ------------------------------------------------------------------------
    // Updates of the slot not yet in the rows
    // ------------------------------------------------------------------------
    // A clear at time t zeroes the count after the updates of time t, so
    // only the updates after the newest clear are added to zero.
    reg                     cut;
    reg  signed [CORR_W-1:0] corr;
    reg                     inc_hit;
    reg                     dec_hit;
    reg                     scan_hit;
    integer                 j;

    always @(*) begin
        cut  = 1'b0;
        corr = {CORR_W{1'b0}};
        for (j = 0; j < WINDOW; j = j + 1) begin
            inc_hit  = upd_valid[j*3 + 0] && (upd_slot[(j*3 + 0)*SLOT_W +: SLOT_W] == op_slot);
            dec_hit  = upd_valid[j*3 + 1] && (upd_slot[(j*3 + 1)*SLOT_W +: SLOT_W] == op_slot);
            scan_hit = upd_valid[j*3 + 2] && (upd_slot[(j*3 + 2)*SLOT_W +: SLOT_W] == op_slot);
            if (!cut) begin
                if (clear_valid[j] && (clear_slot[j*SLOT_W +: SLOT_W] == op_slot)) begin
                    cut = 1'b1;
                end else begin
                    corr = corr + $signed({{(CORR_W - 1){1'b0}}, inc_hit}) -
                           $signed({{(CORR_W - 1){1'b0}}, dec_hit}) -
                           $signed({{(CORR_W - 1){1'b0}}, scan_hit});
                end
            end
        end
    end

    // Same-clock updates of one slot write the source map once, from the
    // first port, and never over a clear of that clock
    reg source_skip;

    always @(*) begin
        source_skip = clear_valid[0] && (clear_slot[0 +: SLOT_W] == op_slot);
        if (OWN_BANK >= 1) begin
            source_skip = source_skip ||
                          upd_valid[0] && (upd_slot[0 +: SLOT_W] == op_slot);
        end
        if (OWN_BANK >= 2) begin
            source_skip = source_skip ||
                          upd_valid[1] && (upd_slot[SLOT_W +: SLOT_W] == op_slot);
        end
    end

    // ------------------------------------------------------------------------
    // Stage 1: rows being read
    // ------------------------------------------------------------------------
    reg                     s1_valid_reg;
    reg  [SLOT_W-1:0]       s1_slot_reg;
    reg  [1:0]              s1_source_reg;
    reg                     s1_zero_reg;
    reg  signed [CORR_W-1:0] s1_corr_reg;
    reg                     s1_skip_reg;

    always @(posedge clk) begin
        if (rst) begin
            s1_valid_reg <= 1'b0;
        end else begin
            s1_valid_reg <= op_valid;
        end
    end

    always @(posedge clk) begin
        s1_slot_reg   <= op_slot;
        s1_source_reg <= op_source;
        s1_zero_reg   <= cut;
        s1_corr_reg   <= corr;
        s1_skip_reg   <= source_skip;
    end

    // ------------------------------------------------------------------------
    // Stage 2: rows registered
    // ------------------------------------------------------------------------
    reg                     s2_valid_reg;
    reg  [SLOT_W-1:0]       s2_slot_reg;
    reg  [CNT_W-1:0]        s2_base_reg;
    reg  signed [CORR_W-1:0] s2_corr_reg;
    reg  [CNT_W-1:0]        s2_other_reg;
    reg  [LIM_W-1:0]        s2_limit0_reg;
    reg  [LIM_W-1:0]        s2_limit1_reg;
    reg                     s2_skip_reg;

    reg                     s3_valid_reg;
    reg  [SLOT_W-1:0]       s3_slot_reg;
    reg  [CNT_W-1:0]        s3_count_reg;
    reg  [CNT_W-1:0]        s3_other_reg;

    wire                    s1_odd   = s1_slot_reg[0];
    wire [ROW_W-1:0]        s1_row   = s1_slot_reg[SLOT_W-1:1];
    wire [2*CNT_W-1:0]      inc_row  = count_row[0*2*CNT_W +: 2*CNT_W];
    wire [2*CNT_W-1:0]      dec_row  = count_row[1*2*CNT_W +: 2*CNT_W];
    wire [2*CNT_W-1:0]      scan_row = count_row[2*2*CNT_W +: 2*CNT_W];

    // Row as this lane writes it in the fourth clock
    wire [2*CNT_W-1:0]      write_row = s3_slot_reg[0] ? {s3_count_reg, s3_other_reg} :
                                                         {s3_other_reg, s3_count_reg};
    wire [ROW_W-1:0]        s3_row    = s3_slot_reg[SLOT_W-1:1];

    reg  [CNT_W-1:0]        base;
    reg  [2*CNT_W-1:0]      own_row;

    always @(*) begin
        case (s1_source_reg)
            `STL_CONN_SRC_INC:  base = s1_odd ? inc_row[CNT_W +: CNT_W] : inc_row[0 +: CNT_W];
            `STL_CONN_SRC_DEC:  base = s1_odd ? dec_row[CNT_W +: CNT_W] : dec_row[0 +: CNT_W];
            `STL_CONN_SRC_SCAN: base = s1_odd ? scan_row[CNT_W +: CNT_W] : scan_row[0 +: CNT_W];
            default:            base = {CNT_W{1'b0}};
        endcase
        if (s1_zero_reg) begin
            base = {CNT_W{1'b0}};
        end

        // The own bank's row as it stands after the write two clocks on
        case (OWN_BANK)
            0:       own_row = inc_row;
            1:       own_row = dec_row;
            2:       own_row = scan_row;
            default: own_row = {(2 * CNT_W){1'b0}};
        endcase
        if (s3_valid_reg && (s3_row == s1_row)) begin
            own_row = write_row;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            s2_valid_reg <= 1'b0;
        end else begin
            s2_valid_reg <= s1_valid_reg;
        end
    end

    always @(posedge clk) begin
        s2_slot_reg   <= s1_slot_reg;
        s2_base_reg   <= base;
        s2_corr_reg   <= s1_corr_reg;
        s2_other_reg  <= s1_odd ? own_row[0 +: CNT_W] : own_row[CNT_W +: CNT_W];
        s2_limit0_reg <= s1_odd ? limit_row[2*LIM_W +: LIM_W] : limit_row[0 +: LIM_W];
        s2_limit1_reg <= s1_odd ? limit_row[3*LIM_W +: LIM_W] : limit_row[LIM_W +: LIM_W];
        s2_skip_reg   <= s1_skip_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: count add and effective limits
    // ------------------------------------------------------------------------
    // Correction sign-extended or cut to the count width
    function [CNT_W-1:0] widen;
        input [CORR_W-1:0] value;
        integer            i;
        begin
            widen = {CNT_W{1'b0}};
            for (i = 0; i < CNT_W; i = i + 1) begin
                widen[i] = value[(i < CORR_W) ? i : CORR_W - 1];
            end
        end
    endfunction

    wire [ROW_W-1:0]        s2_row   = s2_slot_reg[SLOT_W-1:1];
    wire [CNT_W-1:0]        count    = s2_base_reg + widen(s2_corr_reg);
    wire [CNT_W-1:0]        other    = (s3_valid_reg && (s3_row == s2_row)) ?
                                       (s2_slot_reg[0] ? write_row[0 +: CNT_W] :
                                                         write_row[CNT_W +: CNT_W]) :
                                       s2_other_reg;
    wire [2:0]              shift    = (stage >= `STL_CONN_STAGE_TOP) ? 3'd0 :
                                       (`STL_CONN_STAGE_TOP - stage);
    wire [LIM_W-1:0]        scaled0  = s2_limit0_reg >> shift;
    wire [LIM_W-1:0]        scaled1  = s2_limit1_reg >> shift;

    assign stage_slot = s2_slot_reg;

    reg  [LIM_W-1:0]        s3_eff0_reg;
    reg  [LIM_W-1:0]        s3_eff1_reg;
    reg                     s3_set0_reg;
    reg                     s3_set1_reg;
    reg  [`STL_CONN_STAGE_W-1:0] s3_stage_reg;
    reg                     s3_skip_reg;

    always @(posedge clk) begin
        if (rst) begin
            s3_valid_reg <= 1'b0;
        end else begin
            s3_valid_reg <= s2_valid_reg;
        end
    end

    always @(posedge clk) begin
        s3_slot_reg  <= s2_slot_reg;
        s3_count_reg <= count;
        s3_other_reg <= other;
        s3_eff0_reg  <= (scaled0 == {LIM_W{1'b0}}) ? {{(LIM_W - 1){1'b0}}, 1'b1} : scaled0;
        s3_eff1_reg  <= (scaled1 == {LIM_W{1'b0}}) ? {{(LIM_W - 1){1'b0}}, 1'b1} : scaled1;
        s3_set0_reg  <= (s2_limit0_reg != {LIM_W{1'b0}});
        s3_set1_reg  <= (s2_limit1_reg != {LIM_W{1'b0}});
        s3_stage_reg <= stage;
        s3_skip_reg  <= s2_skip_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: limit compare and writes
    // ------------------------------------------------------------------------
    assign done_valid   = s3_valid_reg;
    assign done_slot    = s3_slot_reg;
    assign done_count   = s3_count_reg;
    assign done_stage   = s3_stage_reg;
    assign done_limit0  = s3_set0_reg ? s3_eff0_reg : {LIM_W{1'b0}};
    assign done_limit1  = s3_set1_reg ? s3_eff1_reg : {LIM_W{1'b0}};
    assign done_full0   = s3_set0_reg && (s3_count_reg >= {1'b0, s3_eff0_reg});
    assign done_full1   = s3_set1_reg && (s3_count_reg >= {1'b0, s3_eff1_reg});

    assign bank_wr_en   = (WRITER != 0) && s3_valid_reg;
    assign bank_wr_row  = s3_row;
    assign bank_wr_data = write_row;
    assign source_wr_en = (WRITER != 0) && s3_valid_reg && !s3_skip_reg;

endmodule
