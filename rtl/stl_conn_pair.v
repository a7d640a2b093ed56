// ============================================================================
// stl_conn_pair.v : walker lanes of one even and odd slot pair
// ============================================================================
`include "stl_defs.vh"

module stl_conn_pair #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter CNT_W  = `STL_CONN_CNT_W,
    parameter LIM_W  = `STL_CONN_LIM_W
) (
    input  wire                         clk,
    input  wire                         rst,

    // Visits from the walker
    input  wire                         act_e,
    input  wire [SLOT_W-1:0]            visit_e_slot,
    input  wire [1:0]                   source_e,
    input  wire [`STL_CONN_STAGE_W-1:0] even_stage,
    input  wire                         act_o,
    input  wire [SLOT_W-1:0]            odd_slot,
    input  wire [1:0]                   source_o,
    input  wire [`STL_CONN_STAGE_W-1:0] odd_stage,

    // Update history and landing events
    input  wire [11:0]                  hist_valid,
    input  wire [12*SLOT_W-1:0]         hist_slot,
    input  wire [3:0]                   ev_clear,
    input  wire [4*SLOT_W-1:0]          ev_slot,

    // Shared row reads and the limit write of the same clock
    input  wire [6*CNT_W-1:0]           count_row,
    input  wire [4*LIM_W-1:0]           limit_row,
    input  wire                         limit_wr_en,
    input  wire [SLOT_W-2:0]            limit_wr_row,
    input  wire [4*LIM_W-1:0]           limit_wr_data,

    // Visit results
    output wire                         walk_done,
    output wire [SLOT_W-1:0]            walk_slot,
    output wire                         walk_full0,
    output wire                         walk_full1
);

    localparam ROW_W    = SLOT_W - 1;
    localparam ST_W     = `STL_CONN_STAGE_W;
    localparam COUNT_RW = 2 * CNT_W;
    localparam LIMIT_RW = 4 * LIM_W;

    // Rows of the odd visit are held a clock, with the limit write of that
    // clock applied
    reg [3*COUNT_RW-1:0] odd_count_row_reg;
    reg [LIMIT_RW-1:0]   odd_limit_row_reg;
    reg [1:0]            odd_source_reg;

    always @(posedge clk) begin
        odd_count_row_reg <= count_row;
        odd_limit_row_reg <= (limit_wr_en && (limit_wr_row == odd_slot[SLOT_W-1:1])) ?
                             limit_wr_data : limit_row;
        odd_source_reg    <= source_o;
    end

    // Lanes
    wire                  walk_e_done;
    wire [SLOT_W-1:0]     walk_e_slot;
    wire                  walk_e_full0;
    wire                  walk_e_full1;
    wire [SLOT_W-1:0]     walk_e_stage_slot;
    wire                  walk_o_done;
    wire [SLOT_W-1:0]     walk_o_slot;
    wire                  walk_o_full0;
    wire                  walk_o_full1;
    wire [SLOT_W-1:0]     walk_o_stage_slot;

    wire [CNT_W-1:0]      walk_e_count;
    wire [CNT_W-1:0]      walk_o_count;
    wire [ST_W-1:0]       walk_unused_stage [0:1];
    wire [LIM_W-1:0]      walk_unused_limit [0:3];
    wire [1:0]            walk_unused_wr;
    wire [2*ROW_W-1:0]    walk_unused_row;
    wire [2*COUNT_RW-1:0] walk_unused_data;
    wire [1:0]            walk_unused_source;

    stl_conn_lane #(
        .SLOT_W   (SLOT_W),
        .CNT_W    (CNT_W),
        .LIM_W    (LIM_W),
        .OWN_BANK (3),
        .WINDOW   (3)
    ) u_walk_even (
        .clk          (clk),
        .rst          (rst),
        .op_valid     (act_e),
        .op_slot      (visit_e_slot),
        .op_source    (source_e),
        .upd_valid    (hist_valid[8:0]),
        .upd_slot     (hist_slot[9*SLOT_W-1:0]),
        .clear_valid  (ev_clear[2:0]),
        .clear_slot   (ev_slot[3*SLOT_W-1:0]),
        .count_row    (count_row),
        .limit_row    (limit_row),
        .stage_slot   (walk_e_stage_slot),
        .stage        (even_stage),
        .done_valid   (walk_e_done),
        .done_slot    (walk_e_slot),
        .done_count   (walk_e_count),
        .done_stage   (walk_unused_stage[0]),
        .done_limit0  (walk_unused_limit[0]),
        .done_limit1  (walk_unused_limit[1]),
        .done_full0   (walk_e_full0),
        .done_full1   (walk_e_full1),
        .bank_wr_en   (walk_unused_wr[0]),
        .bank_wr_row  (walk_unused_row[0 +: ROW_W]),
        .bank_wr_data (walk_unused_data[0 +: COUNT_RW]),
        .source_wr_en (walk_unused_source[0])
    );

    stl_conn_lane #(
        .SLOT_W   (SLOT_W),
        .CNT_W    (CNT_W),
        .LIM_W    (LIM_W),
        .OWN_BANK (3),
        .WINDOW   (4)
    ) u_walk_odd (
        .clk          (clk),
        .rst          (rst),
        .op_valid     (act_o),
        .op_slot      (odd_slot),
        .op_source    (odd_source_reg),
        .upd_valid    (hist_valid),
        .upd_slot     (hist_slot),
        .clear_valid  (ev_clear),
        .clear_slot   (ev_slot),
        .count_row    (odd_count_row_reg),
        .limit_row    (odd_limit_row_reg),
        .stage_slot   (walk_o_stage_slot),
        .stage        (odd_stage),
        .done_valid   (walk_o_done),
        .done_slot    (walk_o_slot),
        .done_count   (walk_o_count),
        .done_stage   (walk_unused_stage[1]),
        .done_limit0  (walk_unused_limit[2]),
        .done_limit1  (walk_unused_limit[3]),
        .done_full0   (walk_o_full0),
        .done_full1   (walk_o_full1),
        .bank_wr_en   (walk_unused_wr[1]),
        .bank_wr_row  (walk_unused_row[ROW_W +: ROW_W]),
        .bank_wr_data (walk_unused_data[COUNT_RW +: COUNT_RW]),
        .source_wr_en (walk_unused_source[1])
    );

    wire unused_walk = &{1'b0, walk_e_count, walk_o_count, walk_unused_stage[0],
                         walk_unused_stage[1], walk_unused_limit[0], walk_unused_limit[1],
                         walk_unused_limit[2], walk_unused_limit[3], walk_unused_wr,
                         walk_unused_row, walk_unused_data, walk_unused_source,
                         walk_e_stage_slot, walk_o_stage_slot};

    assign walk_done  = walk_e_done || walk_o_done;
    assign walk_slot  = walk_e_done ? walk_e_slot : walk_o_slot;
    assign walk_full0 = walk_e_done ? walk_e_full0 : walk_o_full0;
    assign walk_full1 = walk_e_done ? walk_e_full1 : walk_o_full1;

endmodule
