// ============================================================================
// stl_p2c_ring.v : consistent-hash ring search over the free map
// ============================================================================
`include "stl_defs.vh"

module stl_p2c_ring #(
    parameter SLOT_W = `STL_DEF_SLOT_W
) (
    input  wire                   clk,
    input  wire [6:3]             run,

    input  wire                   copy,
    input  wire [SLOT_W-1:0]      base,
    input  wire [3:0]             size_log,
    input  wire [SLOT_W-1:0]      offset,

    input  wire [(1<<SLOT_W)-1:0] up_map0,
    input  wire [(1<<SLOT_W)-1:0] up_map1,
    input  wire [(1<<SLOT_W)-1:0] full_map0,
    input  wire [(1<<SLOT_W)-1:0] full_map1,

    // Full-bit writes of the last edge and of the edge before it
    input  wire [3:0]             full_chg_valid,
    input  wire [4*SLOT_W-1:0]    full_chg_slot,
    input  wire [3:0]             full_chg_old0,
    input  wire [3:0]             full_chg_old1,
    input  wire [3:0]             prior_chg_valid,
    input  wire [4*SLOT_W-1:0]    prior_chg_slot,
    input  wire [3:0]             prior_chg_old0,
    input  wire [3:0]             prior_chg_old1,

    output reg                    ring_found,
    output reg  [SLOT_W-1:0]      ring_slot
);

    localparam N_SLOTS = (1 << SLOT_W);
    localparam WORD_W  = 64;
    localparam BIT_W   = 6;
    localparam GROUP_W = SLOT_W - BIT_W;
    localparam GROUPS  = (1 << GROUP_W);

    integer i;

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    // Bits of a 64-bit word at or above a position
    function [WORD_W-1:0] at_or_above;
        input [BIT_W-1:0] position;
        begin
            at_or_above = {WORD_W{1'b1}} << position;
        end
    endfunction

    // Bits of the start word that lie in a pool smaller than a word
    function [WORD_W-1:0] pool_bits;
        input [BIT_W-1:0] anchor;
        input [3:0]       size;
        reg   [BIT_W-1:0] keep;
        integer           b;
        begin
            keep      = {BIT_W{1'b1}} << size;
            pool_bits = {WORD_W{1'b0}};
            for (b = 0; b < WORD_W; b = b + 1) begin
                pool_bits[b] = (size >= BIT_W) || ((b[BIT_W-1:0] ^ anchor) & keep) == {BIT_W{1'b0}};
            end
        end
    endfunction

    // Slots that are up and not full, per copy
    wire [N_SLOTS-1:0] free_map0 = up_map0 & ~full_map0;
    wire [N_SLOTS-1:0] free_map1 = up_map1 & ~full_map1;

    // ------------------------------------------------------------------------
    // Stage 4: group occupancy and the start word
    // ------------------------------------------------------------------------
    // Both map copies are reduced and read before the copy is chosen, so the
    // choice selects words and not every slot of the map.
    wire [SLOT_W-1:0]  low_mask  = ~({SLOT_W{1'b1}} << size_log);
    wire [SLOT_W-1:0]  start     = base | (offset & low_mask);
    reg  [GROUPS-1:0]  group_any0;
    reg  [GROUPS-1:0]  group_any1;

    always @(*) begin
        for (i = 0; i < GROUPS; i = i + 1) begin
            group_any0[i] = |free_map0[i*WORD_W +: WORD_W];
            group_any1[i] = |free_map1[i*WORD_W +: WORD_W];
        end
    end

    wire [GROUPS-1:0]  group_any_next = copy ? group_any1 : group_any0;
    wire [WORD_W-1:0]  start_word0    = free_map0[start[SLOT_W-1:BIT_W]*WORD_W +: WORD_W];
    wire [WORD_W-1:0]  start_word1    = free_map1[start[SLOT_W-1:BIT_W]*WORD_W +: WORD_W];

    reg [GROUPS-1:0] group_any_reg;
    reg [WORD_W-1:0] start_word_reg;
    reg [SLOT_W-1:0] start_reg;
    reg [3:0]        size4_reg;
    reg              copy4_reg;

    always @(posedge clk) begin
        if (run[3]) begin
            group_any_reg  <= group_any_next;
            start_word_reg <= copy ? start_word1 : start_word0;
            start_reg      <= start;
            size4_reg      <= size_log;
            copy4_reg      <= copy;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 5: choose the group
    // ------------------------------------------------------------------------
    wire [GROUP_W-1:0] start_group = start_reg[SLOT_W-1:BIT_W];
    wire [BIT_W-1:0]   start_bit   = start_reg[BIT_W-1:0];
    wire               wide        = size4_reg >= BIT_W;
    wire [WORD_W-1:0]  start_pool  = start_word_reg & pool_bits(start_bit, size4_reg);
    wire               start_high  = |(start_pool & at_or_above(start_bit));
    wire [GROUP_W-1:0] group_keep  = {GROUP_W{1'b1}} << (size4_reg - BIT_W);
    reg  [GROUPS-1:0]  group_pool;
    reg  [GROUPS-1:0]  group_high;
    reg  [GROUP_W-1:0] first_high;
    reg  [GROUP_W-1:0] first_any;

    always @(*) begin
        for (i = 0; i < GROUPS; i = i + 1) begin
            group_pool[i] = group_any_reg[i] &&
                            ((i[GROUP_W-1:0] ^ start_group) & group_keep) == {GROUP_W{1'b0}};
            group_high[i] = group_pool[i] && (i[GROUP_W-1:0] > start_group);
        end
        first_high = {GROUP_W{1'b0}};
        first_any  = {GROUP_W{1'b0}};
        for (i = GROUPS - 1; i >= 0; i = i - 1) begin
            if (group_high[i]) begin
                first_high = i[GROUP_W-1:0];
            end
            if (group_pool[i]) begin
                first_any = i[GROUP_W-1:0];
            end
        end
    end

    reg [GROUP_W-1:0] group_reg;
    reg [BIT_W-1:0]   low_bit_reg;
    reg               found5_reg;
    reg [BIT_W-1:0]   start_bit5_reg;
    reg [3:0]         size5_reg;
    reg               copy5_reg;

    always @(posedge clk) begin
        if (run[4]) begin
            start_bit5_reg <= start_bit;
            size5_reg      <= size4_reg;
            copy5_reg      <= copy4_reg;
            low_bit_reg    <= {BIT_W{1'b0}};
            found5_reg     <= 1'b1;
            if (start_high) begin
                group_reg   <= start_group;
                low_bit_reg <= start_bit;
            end else if (wide && |group_high) begin
                group_reg   <= first_high;
            end else if (wide && |group_pool) begin
                group_reg   <= first_any;
            end else begin
                group_reg   <= start_group;
                found5_reg  <= !wide && |start_pool;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stage 6: fetch and mask the chosen word
    // ------------------------------------------------------------------------
    // The maps have moved on by two edges since stage 4. The full bits
    // written at those edges are put back to their values before them, the
    // older edge last so that its value wins, and the word then matches the
    // occupancy that chose it.
    wire [WORD_W-1:0] free_word = copy5_reg ? free_map1[group_reg*WORD_W +: WORD_W] :
                                              free_map0[group_reg*WORD_W +: WORD_W];
    wire [WORD_W-1:0] up_word   = copy5_reg ? up_map1[group_reg*WORD_W +: WORD_W] :
                                              up_map0[group_reg*WORD_W +: WORD_W];

    wire [7:0]          undo_valid = {prior_chg_valid, full_chg_valid};
    wire [8*SLOT_W-1:0] undo_slot  = {prior_chg_slot, full_chg_slot};
    wire [7:0]          undo_old   = copy5_reg ? {prior_chg_old1, full_chg_old1} :
                                                 {prior_chg_old0, full_chg_old0};
    reg  [WORD_W-1:0]   undo_mask;
    reg  [WORD_W-1:0]   undo_full;
    reg  [SLOT_W-1:0]   undo_one;

    always @(*) begin
        undo_mask = {WORD_W{1'b0}};
        undo_full = {WORD_W{1'b0}};
        for (i = 0; i < 8; i = i + 1) begin
            undo_one = undo_slot[i*SLOT_W +: SLOT_W];
            if (undo_valid[i] && undo_one[SLOT_W-1:BIT_W] == group_reg) begin
                undo_mask[undo_one[BIT_W-1:0]] = 1'b1;
                undo_full[undo_one[BIT_W-1:0]] = undo_old[i];
            end
        end
    end

    wire [WORD_W-1:0] word = (free_word & ~undo_mask) | (up_word & ~undo_full & undo_mask);

    reg [WORD_W-1:0]  word_reg;
    reg [GROUP_W-1:0] group6_reg;
    reg               found6_reg;

    always @(posedge clk) begin
        if (run[5]) begin
            word_reg   <= word & pool_bits(start_bit5_reg, size5_reg) & at_or_above(low_bit_reg);
            group6_reg <= group_reg;
            found6_reg <= found5_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 7: first set bit
    // ------------------------------------------------------------------------
    reg [BIT_W-1:0] first_bit;

    always @(*) begin
        first_bit = {BIT_W{1'b0}};
        for (i = WORD_W - 1; i >= 0; i = i - 1) begin
            if (word_reg[i]) begin
                first_bit = i[BIT_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (run[6]) begin
            ring_found <= found6_reg && |word_reg;
            ring_slot  <= {group6_reg, first_bit};
        end
    end

endmodule
