// ============================================================================
// stl_conn_cfg.v : configuration stage of the connection unit
// ============================================================================
`include "stl_defs.vh"

module stl_conn_cfg #(
    parameter SLOT_W = 12,
    parameter LIM_W  = `STL_CONN_LIM_W
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   init_done,

    // Configuration bus
    input  wire                                   cfg_valid,
    input  wire [`STL_CFG_KIND_W-1:0]             cfg_kind,
    input  wire                                   cfg_copy,
    input  wire [`STL_CFG_ADDR_W-1:0]             cfg_addr,
    input  wire [`STL_CFG_DATA_W-1:0]             cfg_data,
    input  wire [31:0]                            ramp_period,
    input  wire [15:0]                            ramp_time,

    // Rows of the stage's own copies, read in the clock of the word
    output wire                                   rd_en,
    output wire [SLOT_W-2:0]                      rd_row,
    input  wire [4*LIM_W-1:0]                     limit_row,
    input  wire [2*`STL_CONN_RR_W-1:0]            ramp_row,

    // Row writes, in the clock after the word
    output wire [SLOT_W-2:0]                      wr_row,
    output wire                                   limit_wr_en,
    output reg  [4*LIM_W-1:0]                     limit_wr_data,
    output wire                                   ramp_wr_en,
    output reg  [2*`STL_CONN_RR_W-1:0]            ramp_wr_data,

    // A recompute of the full bits of this clock's word
    output wire                                   recompute,

    // Events, entry j of time X - j in the clock after edge X
    output reg  [`STL_CONN_EVENTS-1:0]            ev_add,
    output reg  [`STL_CONN_EVENTS-1:0]            ev_start,
    output reg  [`STL_CONN_EVENTS*SLOT_W-1:0]     ev_slot,
    output reg  [`STL_CONN_LAND-1:0]              ev_clear,
    output wire                                   land_copy_full,
    output wire                                   land_copy,
    output reg  [`STL_CONN_LAND-1:0]              ev_armed,
    output reg  [3*16-1:0]                        ev_stamp
);

    localparam RR_W     = `STL_CONN_RR_W;
    localparam LIMIT_RW = 4 * LIM_W;
    localparam RAMP_RW  = 2 * RR_W;
    localparam EVENTS   = `STL_CONN_EVENTS;
    localparam LAND     = `STL_CONN_LAND;

    wire unused_data = &{1'b0, cfg_addr[`STL_CFG_ADDR_W-1:SLOT_W], cfg_data[`STL_CFG_DATA_W-1:`STL_CFGS_CLEAR+1],
                         cfg_data[`STL_CFGS_INPOOL], cfg_data[`STL_CFGS_POOL], cfg_data[`STL_CFGS_WEIGHT]};

    // ------------------------------------------------------------------------
    // Word and row merge
    // ------------------------------------------------------------------------
    // Slot and dirty words are read from the stage's own row copies in the
    // clock they are on the bus and written back in the next, so a word of
    // time t is in the rows that every lane of time t or later reads.
    wire cfg_is_slot  = (cfg_kind == `STL_CFG_SLOT);
    wire cfg_is_dirty = (cfg_kind == `STL_CFG_DIRTY);
    wire cfg_take     = cfg_valid && init_done && (cfg_is_slot || cfg_is_dirty);

    assign rd_en  = cfg_take;
    assign rd_row = cfg_addr[SLOT_W-1:1];

    wire [`STL_CONN_LIM_W-1:0] cfg_limit = cfg_data[`STL_CFGS_LIMIT];

    reg              cf_valid_reg;
    reg              cf_slot_word_reg;
    reg              cf_copy_reg;
    reg [SLOT_W-1:0] cf_slot_reg;
    reg [LIM_W-1:0]  cf_limit_reg;
    reg [2:0]        cf_ramp_reg;
    reg              cf_reset_reg;
    reg              cf_clear_reg;
    reg              cf_up_reg;

    always @(posedge clk) begin
        if (rst) begin
            cf_valid_reg <= 1'b0;
        end else begin
            cf_valid_reg <= cfg_take;
        end
    end

    always @(posedge clk) begin
        cf_slot_word_reg <= cfg_is_slot;
        cf_copy_reg      <= cfg_copy;
        cf_slot_reg      <= cfg_addr[SLOT_W-1:0];
        cf_limit_reg     <= cfg_limit[LIM_W-1:0];
        cf_ramp_reg      <= cfg_data[`STL_CFGS_RAMP];
        cf_reset_reg     <= cfg_data[`STL_CFGS_RESET];
        cf_clear_reg     <= cfg_data[`STL_CFGS_CLEAR];
        cf_up_reg        <= (cfg_data[`STL_CFGS_ADMIN] == `STL_ADMIN_UP);
    end

    // Rows of the word's slot pair
    wire [LIMIT_RW-1:0] cf_limit_row = limit_row;
    wire [RAMP_RW-1:0]  cf_ramp_row  = ramp_row;
    wire                cf_odd       = cf_slot_reg[0];
    wire [LIM_W-1:0]    old_limit0   = cf_odd ? cf_limit_row[2*LIM_W +: LIM_W] : cf_limit_row[0 +: LIM_W];
    wire [LIM_W-1:0]    old_limit1   = cf_odd ? cf_limit_row[3*LIM_W +: LIM_W] : cf_limit_row[LIM_W +: LIM_W];
    wire [RR_W-1:0]     old_record   = cf_odd ? cf_ramp_row[RR_W +: RR_W] : cf_ramp_row[0 +: RR_W];

    wire cf_slot_word = cf_valid_reg && cf_slot_word_reg;
    wire cf_dirty     = cf_valid_reg && !cf_slot_word_reg;
    wire limit_same   = (cf_limit_reg == (cf_copy_reg ? old_limit1 : old_limit0));
    wire limit_other  = (cf_limit_reg == (cf_copy_reg ? old_limit0 : old_limit1));
    wire cf_armed     = (cf_ramp_reg != 3'd0) && (ramp_period != 32'd0);
    wire cf_add       = cf_slot_word && cf_reset_reg;
    wire cf_start     = cf_dirty && old_record[`STL_CONN_RR_ARMED] && !old_record[`STL_CONN_RR_HOLD];

    // A changed limit is followed by the slot's full bits: MEMBER_ADD and an
    // unexpected limit are recomputed in the shared lane, and a limit copied
    // from the other copy (the fold) copies that copy's full bit.
    wire cf_copy_full = cf_slot_word && !cf_reset_reg && !limit_same && limit_other;
    wire cf_recompute = cf_add || cf_slot_word && !limit_same && !limit_other;

    reg [LIM_W-1:0] new_limit0;
    reg [LIM_W-1:0] new_limit1;
    reg [RR_W-1:0]  new_record;

    always @(*) begin
        new_limit0 = old_limit0;
        new_limit1 = old_limit1;
        if (cf_slot_word && !cf_copy_reg) begin
            new_limit0 = cf_limit_reg;
        end
        if (cf_slot_word && cf_copy_reg) begin
            new_limit1 = cf_limit_reg;
        end

        // A word that leaves the slot anything but up keeps an armed ramp
        // from starting at the next commit
        new_record = old_record;
        if (cf_add) begin
            new_record[`STL_CONN_RR_RAMP]  = cf_ramp_reg;
            new_record[`STL_CONN_RR_ARMED] = cf_armed;
            new_record[`STL_CONN_RR_HOLD]  = 1'b0;
        end else if (cf_slot_word && !cf_up_reg) begin
            new_record[`STL_CONN_RR_HOLD]  = 1'b1;
        end
        if (cf_start) begin
            new_record[`STL_CONN_RR_ARMED] = 1'b0;
            new_record[`STL_CONN_RR_STAMP] = ramp_time;
        end

        limit_wr_data = cf_odd ? {new_limit1, new_limit0, cf_limit_row[0 +: 2*LIM_W]} :
                                 {cf_limit_row[2*LIM_W +: 2*LIM_W], new_limit1, new_limit0};
        ramp_wr_data  = cf_odd ? {new_record, cf_ramp_row[0 +: RR_W]} :
                                 {cf_ramp_row[RR_W +: RR_W], new_record};
    end

    assign wr_row       = cf_slot_reg[SLOT_W-1:1];
    assign limit_wr_en  = cf_slot_word && !limit_same;
    assign ramp_wr_en   = cf_valid_reg && (new_record != old_record);
    assign recompute    = cf_recompute;

    // ------------------------------------------------------------------------
    // Configuration events, entry j of time X - j in the clock after edge X
    // ------------------------------------------------------------------------
    // The walker looks back EVENTS entries for adds and starts, the lanes
    // LAND entries for the rest.
    reg  [EVENTS-1:1]            ev_add_reg;
    reg  [EVENTS-1:1]            ev_start_reg;
    reg  [(EVENTS-1)*SLOT_W-1:0] ev_slot_reg;
    reg  [LAND-1:1]              ev_clear_reg;
    reg  [LAND-1:0]              ev_copy_full;
    reg  [LAND-1:0]              ev_copy;
    reg  [LAND-1:1]              ev_copy_full_reg;
    reg  [LAND-1:1]              ev_copy_reg;
    reg  [LAND-1:1]              ev_armed_reg;
    reg  [2*16-1:0]              ev_stamp_reg;

    always @(*) begin
        ev_add       = {ev_add_reg, cf_add};
        ev_start     = {ev_start_reg, cf_start};
        ev_slot      = {ev_slot_reg, cf_slot_reg};
        ev_clear     = {ev_clear_reg, cf_add && cf_clear_reg};
        ev_copy_full = {ev_copy_full_reg, cf_copy_full};
        ev_copy      = {ev_copy_reg, cf_copy_reg};
        ev_armed     = {ev_armed_reg, cf_armed};
        ev_stamp     = {ev_stamp_reg, ramp_time};
    end

    always @(posedge clk) begin
        if (rst) begin
            ev_add_reg       <= {(EVENTS - 1){1'b0}};
            ev_start_reg     <= {(EVENTS - 1){1'b0}};
            ev_clear_reg     <= {(LAND - 1){1'b0}};
            ev_copy_full_reg <= {(LAND - 1){1'b0}};
        end else begin
            ev_add_reg       <= ev_add[EVENTS-2:0];
            ev_start_reg     <= ev_start[EVENTS-2:0];
            ev_clear_reg     <= ev_clear[LAND-2:0];
            ev_copy_full_reg <= ev_copy_full[LAND-2:0];
        end
    end

    assign land_copy_full = ev_copy_full[LAND-1];
    assign land_copy      = ev_copy[LAND-1];

    always @(posedge clk) begin
        ev_slot_reg  <= ev_slot[(EVENTS-1)*SLOT_W-1:0];
        ev_copy_reg  <= ev_copy[LAND-2:0];
        ev_armed_reg <= ev_armed[LAND-2:0];
        ev_stamp_reg <= ev_stamp[2*16-1:0];
    end

endmodule
