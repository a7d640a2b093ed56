// ============================================================================
// stl_sync_queue.v : record queue of the active side
// ============================================================================
`include "stl_defs.vh"

module stl_sync_queue #(
    parameter BKT_W = `STL_DEF_BKT_W
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               enable,
    input  wire                               flush,

    input  wire                               chg_valid,
    input  wire [`STL_SQ_LANES-1:0]           chg_mask,
    input  wire [BKT_W-1:0]                   chg_bkt_a,
    input  wire [BKT_W-1:0]                   chg_bkt_b,
    input  wire [`STL_STASH_W-1:0]            chg_stash,
    input  wire [`STL_SQ_LANES*`STL_SF_W-1:0] chg_state,
    input  wire                               chg_walk,
    input  wire                               chg_walk_first,
    input  wire                               chg_walk_last,
    input  wire [7:0]                         chg_walk_gen,

    input  wire                               walk_active,
    input  wire [7:0]                         walk_gen,

    output wire                               drop,
    output wire [3:0]                         drop_count,
    output wire                               walk_room,

    output wire                               head_valid,
    input  wire                               head_pop,
    output wire [1:0]                         head_item,
    output wire [3:0]                         head_lane,
    output wire [7:0]                         head_gen,
    output wire [BKT_W-1:0]                   head_index,
    output wire [`STL_SF_W-1:0]               head_state
);

    localparam LANES     = `STL_SQ_LANES;
    localparam DEPTH_W   = `STL_SQ_DEPTH_W;
    localparam DEPTH     = 1 << DEPTH_W;
    localparam SF_W      = `STL_SF_W;
    localparam ENTRY_W   = BKT_W + SF_W;
    localparam MASK_W    = 2 + 8 + LANES;
    localparam ROOM_MAX  = DEPTH - `STL_SQ_INFLIGHT - 1;
    localparam STAGE_W   = 2 + 4 + 8 + ENTRY_W;

    // Item codes of the issue stage
    localparam [1:0] ITEM_DATA  = 2'd0;
    localparam [1:0] ITEM_START = 2'd1;
    localparam [1:0] ITEM_END   = 2'd2;

    // ------------------------------------------------------------------------
    // Change input register
    // ------------------------------------------------------------------------
    reg                       in_valid_reg;
    reg [LANES-1:0]           in_mask_reg;
    reg [BKT_W-1:0]           in_bkt_a_reg;
    reg [BKT_W-1:0]           in_bkt_b_reg;
    reg [`STL_STASH_W-1:0]    in_stash_reg;
    reg [LANES*SF_W-1:0]      in_state_reg;
    reg                       in_first_reg;
    reg                       in_last_reg;
    reg [7:0]                 in_gen_reg;

    wire in_load = enable && chg_valid && (chg_mask != {LANES{1'b0}});

    always @(posedge clk) begin
        if (rst || flush) begin
            in_valid_reg <= 1'b0;
        end else begin
            in_valid_reg <= in_load;
        end
    end

    always @(posedge clk) begin
        if (in_load) begin
            in_mask_reg  <= chg_mask;
            in_bkt_a_reg <= chg_bkt_a;
            in_bkt_b_reg <= chg_bkt_b;
            in_stash_reg <= chg_stash;
            in_state_reg <= chg_state;
            in_first_reg <= chg_walk && chg_walk_first;
            in_last_reg  <= chg_walk && chg_walk_last;
            in_gen_reg   <= chg_walk_gen;
        end
    end

    // ------------------------------------------------------------------------
    // Lane pointers and room
    // ------------------------------------------------------------------------
    reg  [DEPTH_W:0]   lane_wr_reg [0:LANES-1];
    reg  [DEPTH_W:0]   lane_rd_reg [0:LANES-1];
    wire [LANES-1:0]   lane_full;
    wire [LANES-1:0]   lane_room;
    wire [LANES-1:0]   lane_read;

    wire               mask_ready;
    wire [DEPTH_W:0]   mask_count;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_room
            wire [DEPTH_W:0] count = lane_wr_reg[lane] - lane_rd_reg[lane];

            assign lane_full[lane] = count[DEPTH_W];
            assign lane_room[lane] = (count <= ROOM_MAX);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Enqueue or drop
    // ------------------------------------------------------------------------
    // An operation enters whole or not at all, so a partly written
    // operation never reaches the link.
    wire fits    = mask_ready && ((in_mask_reg & lane_full) == {LANES{1'b0}});
    wire enqueue = in_valid_reg && fits;

    assign drop = in_valid_reg && !fits;

    reg [3:0] mask_ones;
    integer   bit_scan;

    always @(*) begin
        mask_ones = 4'd0;
        for (bit_scan = 0; bit_scan < LANES; bit_scan = bit_scan + 1) begin
            mask_ones = mask_ones + {3'd0, in_mask_reg[bit_scan]};
        end
    end

    assign drop_count = drop ? mask_ones : 4'd0;

    // Walk flags count only for the walk that is running now
    wire in_current = walk_active && (in_gen_reg == walk_gen);
    wire in_start   = in_first_reg && in_current;
    wire in_end     = in_last_reg && in_current;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pointer
            always @(posedge clk) begin
                if (rst || flush) begin
                    lane_wr_reg[lane] <= {(DEPTH_W + 1){1'b0}};
                    lane_rd_reg[lane] <= {(DEPTH_W + 1){1'b0}};
                end else begin
                    if (enqueue && in_mask_reg[lane]) begin
                        lane_wr_reg[lane] <= lane_wr_reg[lane] + 1'b1;
                    end
                    if (lane_read[lane]) begin
                        lane_rd_reg[lane] <= lane_rd_reg[lane] + 1'b1;
                    end
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Walk gate
    // ------------------------------------------------------------------------
    reg walk_room_reg;

    always @(posedge clk) begin
        if (rst || flush) begin
            walk_room_reg <= 1'b0;
        end else begin
            walk_room_reg <= enable && (&lane_room) && (mask_count <= ROOM_MAX);
        end
    end

    assign walk_room = walk_room_reg;

    // ------------------------------------------------------------------------
    // Lane RAMs
    // ------------------------------------------------------------------------
    wire [ENTRY_W-1:0] lane_data [0:LANES-1];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [BKT_W-1:0] index;

            if (lane == LANES - 1) begin : g_stash
                assign index = {{(BKT_W - `STL_STASH_W){1'b0}}, in_stash_reg};
            end else if (lane >= 4) begin : g_sub_b
                assign index = in_bkt_b_reg;
            end else begin : g_sub_a
                assign index = in_bkt_a_reg;
            end

            stl_ram_1r1w #(
                .WIDTH   (ENTRY_W),
                .ADDR_W  (DEPTH_W)
            ) u_ram (
                .clk     (clk),
                .wr_en   (enqueue && in_mask_reg[lane]),
                .wr_addr (lane_wr_reg[lane][DEPTH_W-1:0]),
                .wr_data ({index, in_state_reg[lane*SF_W +: SF_W]}),
                .rd_en   (lane_read[lane]),
                .rd_addr (lane_rd_reg[lane][DEPTH_W-1:0]),
                .rd_data (lane_data[lane])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Mask FIFO
    // ------------------------------------------------------------------------
    wire               mask_valid;
    wire               mask_pop;
    wire [MASK_W-1:0]  mask_head;

    stl_fifo #(
        .WIDTH   (MASK_W),
        .DEPTH_W (DEPTH_W)
    ) u_mask_fifo (
        .clk     (clk),
        .rst     (rst || flush),
        .s_valid (enqueue),
        .s_ready (mask_ready),
        .s_data  ({in_start, in_end, in_gen_reg, in_mask_reg}),
        .m_valid (mask_valid),
        .m_ready (mask_pop),
        .m_data  (mask_head),
        .count   (mask_count)
    );

    wire             head_start = mask_head[MASK_W-1];
    wire             head_end   = mask_head[MASK_W-2];
    wire [7:0]       head_wgen  = mask_head[LANES +: 8];
    wire [LANES-1:0] head_mask  = mask_head[LANES-1:0];

    // ------------------------------------------------------------------------
    // Issue, one item a clock
    // ------------------------------------------------------------------------
    // Items of the head operation go out as WALK_START, its lanes from A0 to
    // the stash, then WALK_END. The lanes already read are kept in a mask
    // so the next item follows from the head entry without a bubble.
    reg  [LANES-1:0] issued_reg;
    reg              start_done_reg;

    wire             stage_ready;
    wire [LANES-1:0] remaining = head_mask & ~issued_reg;
    wire [LANES-1:0] lowest    = remaining & (~remaining + 1'b1);
    wire [LANES-1:0] after     = remaining & ~lowest;

    reg  [1:0]       item;
    reg              item_last;

    always @(*) begin
        if (head_start && !start_done_reg) begin
            item      = ITEM_START;
            item_last = (remaining == {LANES{1'b0}}) && !head_end;
        end else if (remaining != {LANES{1'b0}}) begin
            item      = ITEM_DATA;
            item_last = (after == {LANES{1'b0}}) && !head_end;
        end else begin
            item      = ITEM_END;
            item_last = 1'b1;
        end
    end

    wire issue = mask_valid && stage_ready;

    assign mask_pop  = issue && item_last;
    assign lane_read = (issue && (item == ITEM_DATA)) ? lowest : {LANES{1'b0}};

    always @(posedge clk) begin
        if (rst || flush || mask_pop) begin
            issued_reg     <= {LANES{1'b0}};
            start_done_reg <= 1'b0;
        end else if (issue) begin
            issued_reg <= issued_reg | lane_read;
            if (item == ITEM_START) begin
                start_done_reg <= 1'b1;
            end
        end
    end

    reg [3:0] lowest_index;
    integer   lane_scan;

    always @(*) begin
        lowest_index = 4'd0;
        for (lane_scan = LANES - 1; lane_scan >= 0; lane_scan = lane_scan - 1) begin
            if (lowest[lane_scan]) begin
                lowest_index = lane_scan[3:0];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read stage
    // ------------------------------------------------------------------------
    reg        read_valid_reg;
    reg [1:0]  read_item_reg;
    reg [3:0]  read_lane_reg;
    reg [7:0]  read_gen_reg;

    always @(posedge clk) begin
        if (rst || flush) begin
            read_valid_reg <= 1'b0;
        end else begin
            read_valid_reg <= issue;
        end
    end

    always @(posedge clk) begin
        if (issue) begin
            read_item_reg <= item;
            read_lane_reg <= lowest_index;
            read_gen_reg  <= head_wgen;
        end
    end

    reg [ENTRY_W-1:0] read_entry;
    integer           lane_pick;

    always @(*) begin
        read_entry = {ENTRY_W{1'b0}};
        for (lane_pick = 0; lane_pick < LANES; lane_pick = lane_pick + 1) begin
            if (read_lane_reg == lane_pick[3:0]) begin
                read_entry = lane_data[lane_pick];
            end
        end
        if (read_item_reg != ITEM_DATA) begin
            read_entry = {ENTRY_W{1'b0}};
        end
    end

    // ------------------------------------------------------------------------
    // Stage FIFO toward the emitter
    // ------------------------------------------------------------------------
    // Reads are issued only while the stage FIFO can take every item already
    // read, so a stalled link never loses or repeats a RAM word.
    localparam STAGE_DEPTH_W = 2;

    wire [STAGE_DEPTH_W:0] stage_count;
    wire                   stage_in_ready;
    wire [STAGE_W-1:0]     stage_head;

    assign stage_ready = ({{(STAGE_DEPTH_W){1'b0}}, read_valid_reg} + stage_count) <
                         (1 << STAGE_DEPTH_W);

    stl_fifo #(
        .WIDTH   (STAGE_W),
        .DEPTH_W (STAGE_DEPTH_W)
    ) u_stage_fifo (
        .clk     (clk),
        .rst     (rst || flush),
        .s_valid (read_valid_reg),
        .s_ready (stage_in_ready),
        .s_data  ({read_item_reg, read_lane_reg, read_gen_reg, read_entry}),
        .m_valid (head_valid),
        .m_ready (head_pop),
        .m_data  (stage_head),
        .count   (stage_count)
    );

    wire unused_stage = &{1'b0, stage_in_ready};

    assign head_item  = stage_head[STAGE_W-1 -: 2];
    assign head_lane  = stage_head[STAGE_W-3 -: 4];
    assign head_gen   = stage_head[STAGE_W-7 -: 8];
    assign head_index = stage_head[SF_W +: BKT_W];
    assign head_state = stage_head[SF_W-1:0];

endmodule
