// ============================================================================
// stl_sync_rx.v : sync record receiver and record checks
// ============================================================================
`include "stl_defs.vh"

module stl_sync_rx #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB,
    parameter SLOT_W   = `STL_DEF_SLOT_W,
    parameter BKT_W    = `STL_DEF_BKT_W
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     init_done,
    input  wire                     room,
    input  wire [31:0]              geom,

    input  wire                     s_sync_tvalid,
    output wire                     s_sync_tready,
    input  wire [`STL_SYNC_W-1:0]   s_sync_tdata,

    output wire                     rec_valid,
    output wire [3:0]               rec_kind,
    output wire [1:0]               rec_state,
    output wire [15:0]              rec_seq,
    output wire [7:0]               rec_gen,
    output wire [31:0]              rec_geom,
    output wire [`STL_SLOC_W-1:0]   rec_loc,
    output wire [`STL_SF_W-1:0]     rec_flow,
    output wire                     rec_crc_ok,
    output wire                     rec_kind_ok,
    output wire                     rec_range_ok,
    output wire                     rec_geom_ok,
    output wire [1:0]               in_flight
);

    // ------------------------------------------------------------------------
    // Input register
    // ------------------------------------------------------------------------
    reg                   in_valid_reg;
    reg [`STL_SYNC_W-1:0] in_data_reg;

    wire accept = s_sync_tvalid && s_sync_tready;

    assign s_sync_tready = !rst && init_done && room;

    always @(posedge clk) begin
        if (rst) begin
            in_valid_reg <= 1'b0;
        end else begin
            in_valid_reg <= accept;
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            in_data_reg <= s_sync_tdata;
        end
    end

    // ------------------------------------------------------------------------
    // Field checks
    // ------------------------------------------------------------------------
    wire [3:0]  kind      = in_data_reg[`STL_SR_KIND];
    wire        is_data   = (kind == `STL_SRK_DATA);
    wire        kind_ok   = (kind >= `STL_SRK_DATA) && (kind <= `STL_SRK_STATUS);
    wire        loc_stash = in_data_reg[`STL_SR_LOC_STASH];
    wire        loc_sub   = in_data_reg[`STL_SR_LOC_SUB];
    wire [1:0]  loc_way   = in_data_reg[`STL_SR_LOC_WAY];
    wire [12:0] loc_index = in_data_reg[`STL_SR_LOC_INDEX];
    wire [11:0] member    = in_data_reg[`STL_SR_MEMBER];

    wire stash_ok  = (loc_index < 13'd8) && !loc_sub && (loc_way == 2'd0);
    localparam [13:0] INDEX_LIMIT  = 14'd1 << BKT_W;
    localparam [12:0] MEMBER_LIMIT = 13'd1 << SLOT_W;

    wire way_ok    = ({1'b0, loc_index} < INDEX_LIMIT);
    wire member_ok = ({1'b0, member} < MEMBER_LIMIT);
    wire range_ok  = !is_data || ((loc_stash ? stash_ok : way_ok) && member_ok);
    wire geom_ok   = is_data || (in_data_reg[`STL_SR_GEOM] == geom);

    wire [15:0] crc;

    generate
        if (HAS_FTAB != 0) begin : g_crc
            stl_sync_crc u_crc (
                .body (in_data_reg[`STL_SR_BODY]),
                .crc  (crc)
            );
        end else begin : g_no_crc
            assign crc = in_data_reg[`STL_SR_CRC];

            wire unused_body = &{1'b0, in_data_reg[175:128], in_data_reg[7:6]};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Check register
    // ------------------------------------------------------------------------
    reg                   rec_valid_reg;
    reg [127:8]           rec_high_reg;
    reg [5:0]             rec_low_reg;
    reg                   crc_ok_reg;
    reg                   kind_ok_reg;
    reg                   range_ok_reg;
    reg                   geom_ok_reg;

    always @(posedge clk) begin
        if (rst) begin
            rec_valid_reg <= 1'b0;
        end else begin
            rec_valid_reg <= in_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (in_valid_reg) begin
            rec_high_reg <= in_data_reg[127:8];
            rec_low_reg  <= in_data_reg[5:0];
            crc_ok_reg   <= (crc == in_data_reg[`STL_SR_CRC]);
            kind_ok_reg  <= kind_ok;
            range_ok_reg <= range_ok;
            geom_ok_reg  <= geom_ok;
        end
    end

    wire [127:0] rec_word        = {rec_high_reg, 2'b00, rec_low_reg};
    wire         unused_reserved = &{1'b0, rec_word[7:6]};

    assign rec_valid    = rec_valid_reg;
    assign rec_kind     = rec_word[`STL_SR_KIND];
    assign rec_state    = rec_word[`STL_SR_STATE];
    assign rec_seq      = rec_word[`STL_SR_SEQ];
    assign rec_gen      = rec_word[`STL_SR_GEN];
    assign rec_geom     = rec_word[`STL_SR_GEOM];
    assign rec_loc      = {rec_word[`STL_SR_LOC_INDEX], rec_word[`STL_SR_LOC_WAY],
                           rec_word[`STL_SR_LOC_SUB], rec_word[`STL_SR_LOC_STASH]};
    assign rec_flow     = {rec_word[`STL_SR_MEMBER], rec_word[`STL_SR_FP],
                           rec_word[`STL_SR_CLOSING], rec_word[`STL_SR_VALID]};
    assign rec_crc_ok   = crc_ok_reg;
    assign rec_kind_ok  = kind_ok_reg;
    assign rec_range_ok = range_ok_reg;
    assign rec_geom_ok  = geom_ok_reg;
    assign in_flight    = {1'b0, in_valid_reg} + {1'b0, rec_valid_reg};

endmodule
