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
    output wire [`STL_SQ_DEPTH_W+3:0]         drop_count,
    output wire                               walk_room,
    output wire                               walk_slot_room,

    output wire                               head_valid,
    input  wire                               head_pop,
    output wire [1:0]                         head_item,
    output wire [7:0]                         head_gen,
    output wire [95:0]                        head_fields,
    output wire [15:0]                        head_crc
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
    wire fits     = mask_ready && ((in_mask_reg & lane_full) == {LANES{1'b0}});
    wire enqueue  = in_valid_reg && fits;
    wire drop_now = in_valid_reg && !fits;

    reg [3:0] mask_ones;
    integer   bit_scan;

    always @(*) begin
        mask_ones = 4'd0;
        for (bit_scan = 0; bit_scan < LANES; bit_scan = bit_scan + 1) begin
            mask_ones = mask_ones + {3'd0, in_mask_reg[bit_scan]};
        end
    end

    wire [3:0] drop_count_now = drop_now ? mask_ones : 4'd0;

    // A drop reaches the state machine a clock later, which keeps the lane
    // compares out of its next-state and event logic
    reg       drop_reg;
    reg [3:0] drop_count_reg;

    always @(posedge clk) begin
        if (rst || flush) begin
            drop_reg       <= 1'b0;
            drop_count_reg <= 4'd0;
        end else begin
            drop_reg       <= drop_now;
            drop_count_reg <= drop_count_now;
        end
    end

    assign drop = drop_reg;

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
    // A forced slot is decided a clock ahead of its walk op. The slot gate
    // leaves one place more, and a lane or the mask FIFO gains at most one
    // entry a clock, so the walk gate is still open when the slot falls.
    reg walk_room_reg;
    reg walk_slot_room_reg;

    wire [LANES-1:0] lane_slot_room;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slot_room
            wire [DEPTH_W:0] count = lane_wr_reg[lane] - lane_rd_reg[lane];

            assign lane_slot_room[lane] = (count < ROOM_MAX);
        end
    endgenerate

    always @(posedge clk) begin
        if (rst || flush) begin
            walk_room_reg      <= 1'b0;
            walk_slot_room_reg <= 1'b0;
        end else begin
            walk_room_reg      <= enable && (&lane_room) && (mask_count <= ROOM_MAX);
            walk_slot_room_reg <= enable && (&lane_slot_room) && (mask_count < ROOM_MAX);
        end
    end

    assign walk_room      = walk_room_reg;
    assign walk_slot_room = walk_slot_room_reg;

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

            // An empty location is stored with zero closing, member and
            // fingerprint, as its record carries them
            wire [SF_W-1:0] state  = in_state_reg[lane*SF_W +: SF_W];
            wire [SF_W-1:0] stored = state & {SF_W{state[`STL_SF_VALID]}};

            stl_ram_1r1w #(
                .WIDTH   (ENTRY_W),
                .ADDR_W  (DEPTH_W)
            ) u_ram (
                .clk     (clk),
                .wr_en   (enqueue && in_mask_reg[lane]),
                .wr_addr (lane_wr_reg[lane][DEPTH_W-1:0]),
                .wr_data ({index, stored}),
                .rd_en   (lane_read[lane]),
                .rd_addr (lane_rd_reg[lane][DEPTH_W-1:0]),
                .rd_data (lane_data[lane])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Mask FIFO
    // ------------------------------------------------------------------------
    wire               mask_fifo_valid;
    wire [MASK_W-1:0]  mask_fifo_data;
    wire               mask_load;
    wire               mask_pop;

    stl_fifo #(
        .WIDTH   (MASK_W),
        .DEPTH_W (DEPTH_W)
    ) u_mask_fifo (
        .clk     (clk),
        .rst     (rst || flush),
        .s_valid (enqueue),
        .s_ready (mask_ready),
        .s_data  ({in_start, in_end, in_gen_reg, in_mask_reg}),
        .m_valid (mask_fifo_valid),
        .m_ready (mask_load),
        .m_data  (mask_fifo_data),
        .count   (mask_count)
    );

    // The head operation sits in a register, which keeps the FIFO's read
    // mux out of the issue path
    reg                mask_valid_reg;
    reg  [MASK_W-1:0]  mask_head_reg;

    assign mask_load = mask_fifo_valid && (!mask_valid_reg || mask_pop);

    always @(posedge clk) begin
        if (rst || flush) begin
            mask_valid_reg <= 1'b0;
        end else if (mask_load) begin
            mask_valid_reg <= 1'b1;
        end else if (mask_pop) begin
            mask_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (mask_load) begin
            mask_head_reg <= mask_fifo_data;
        end
    end

    wire             head_start = mask_head_reg[MASK_W-1];
    wire             head_end   = mask_head_reg[MASK_W-2];
    wire [7:0]       head_wgen  = mask_head_reg[LANES +: 8];
    wire [LANES-1:0] head_mask  = mask_head_reg[LANES-1:0];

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

    wire issue = mask_valid_reg && stage_ready;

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
    wire                   stage_push;
    wire                   stage_in_ready;
    wire                   stage_valid;
    wire                   stage_load;
    wire [STAGE_W-1:0]     stage_data;

    assign stage_ready = ({{(STAGE_DEPTH_W){1'b0}}, read_valid_reg} + stage_count) <
                         (1 << STAGE_DEPTH_W);

    // A record read in the clock before a flush is not pushed, because the
    // flush already holds the FIFO in reset. It is counted with the discard.
    assign stage_push = read_valid_reg && !flush;

    stl_fifo #(
        .WIDTH   (STAGE_W),
        .DEPTH_W (STAGE_DEPTH_W)
    ) u_stage_fifo (
        .clk     (clk),
        .rst     (rst || flush),
        .s_valid (stage_push),
        .s_ready (stage_in_ready),
        .s_data  ({read_item_reg, read_lane_reg, read_gen_reg, read_entry}),
        .m_valid (stage_valid),
        .m_ready (stage_load),
        .m_data  (stage_data),
        .count   (stage_count)
    );

    // ------------------------------------------------------------------------
    // DATA fields and their CRC share
    // ------------------------------------------------------------------------
    // Bits 127:32 of a DATA record do not depend on the state or sequence
    // number, so their share of the CRC is formed here, a stage ahead of
    // the emitter, which adds only the share of the header.
    wire [1:0]         stage_item  = stage_data[STAGE_W-1 -: 2];
    wire [3:0]         stage_lane  = stage_data[STAGE_W-3 -: 4];
    wire [7:0]         stage_gen   = stage_data[STAGE_W-7 -: 8];
    wire [BKT_W-1:0]   stage_index = stage_data[SF_W +: BKT_W];
    wire [SF_W-1:0]    stage_state = stage_data[SF_W-1:0];

    wire               lane_stash  = (stage_lane == 4'd8);

    reg  [`STL_SR_BODY_W-1:0] fields;

    always @(*) begin
        fields                     = {`STL_SR_BODY_W{1'b0}};
        fields[`STL_SR_LOC_STASH]  = lane_stash;
        fields[`STL_SR_LOC_SUB]    = !lane_stash && stage_lane[2];
        fields[`STL_SR_LOC_WAY]    = lane_stash ? 2'd0 : stage_lane[1:0];
        fields[`STL_SR_LOC_INDEX]  = {{(13 - BKT_W){1'b0}}, stage_index};
        fields[`STL_SR_VALID]      = stage_state[`STL_SF_VALID];
        fields[`STL_SR_CLOSING]    = stage_state[`STL_SF_CLOSING];
        fields[`STL_SR_MEMBER]     = stage_state[`STL_SF_MEMBER];
        fields[`STL_SR_FP]         = stage_state[`STL_SF_FP];
    end

    wire [15:0] fields_crc;

    stl_sync_crc #(
        .WITH_INIT (0)
    ) u_fields_crc (
        .body      (fields),
        .crc       (fields_crc)
    );

    // ------------------------------------------------------------------------
    // Head register toward the emitter
    // ------------------------------------------------------------------------
    reg          stage_head_valid_reg;
    reg  [1:0]   head_item_reg;
    reg  [7:0]   head_gen_reg;
    reg  [95:0]  head_fields_reg;
    reg  [15:0]  head_crc_reg;

    assign stage_load = stage_valid && (!stage_head_valid_reg || head_pop);

    always @(posedge clk) begin
        if (rst || flush) begin
            stage_head_valid_reg <= 1'b0;
        end else if (stage_load) begin
            stage_head_valid_reg <= 1'b1;
        end else if (head_pop) begin
            stage_head_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (stage_load) begin
            head_item_reg   <= stage_item;
            head_gen_reg    <= stage_gen;
            head_fields_reg <= fields[127:32];
            head_crc_reg    <= fields_crc;
        end
    end

    wire unused_stage = &{1'b0, stage_in_ready, fields[175:128], fields[31:0]};

    // ------------------------------------------------------------------------
    // Records discarded by a flush
    // ------------------------------------------------------------------------
    // Every DATA record from its enqueue until the emitter takes it is held,
    // and so is the operation in the input register when the flush starts.
    // The total is settled two clocks into the flush and counted as dropped
    // then, which keeps the adds in separate stages.
    localparam HELD_W = DEPTH_W + 4;

    reg              flushing_reg;
    reg              settle_reg;
    reg              discard_reg;
    reg  [3:0]       held_in_reg;
    reg              held_out_reg;
    reg  [HELD_W-1:0] held_reg;

    wire flush_start = flush && !flushing_reg;
    wire held_enter  = (enqueue && !flush) || (flush_start && in_valid_reg);

    always @(posedge clk) begin
        if (rst) begin
            flushing_reg <= 1'b1;
            settle_reg   <= 1'b0;
            discard_reg  <= 1'b0;
            held_in_reg  <= 4'd0;
            held_out_reg <= 1'b0;
            held_reg     <= {HELD_W{1'b0}};
        end else begin
            flushing_reg <= flush;
            settle_reg   <= flush_start;
            discard_reg  <= settle_reg;
            held_in_reg  <= held_enter ? mask_ones : 4'd0;
            held_out_reg <= !flush && head_pop && (head_item_reg == ITEM_DATA);
            if (discard_reg) begin
                held_reg <= {HELD_W{1'b0}};
            end else begin
                held_reg <= held_reg + {{(HELD_W - 4){1'b0}}, held_in_reg} -
                            {{(HELD_W - 1){1'b0}}, held_out_reg};
            end
        end
    end

    assign drop_count = discard_reg ? held_reg : {{(HELD_W - 4){1'b0}}, drop_count_reg};

    assign head_valid  = stage_head_valid_reg;
    assign head_item   = head_item_reg;
    assign head_gen    = head_gen_reg;
    assign head_fields = head_fields_reg;
    assign head_crc    = head_crc_reg;

endmodule
