// ============================================================================
// stl_p2c_ring.v : consistent-hash ring search over the up map
// ============================================================================
`include "stl_defs.vh"

module stl_p2c_ring #(
    parameter SLOT_W = `STL_DEF_SLOT_W
) (
    input  wire                  clk,
    input  wire [3:0]            run,

    input  wire                  copy,
    input  wire [SLOT_W-1:0]     base,
    input  wire [3:0]            size_log,
    input  wire [SLOT_W-1:0]     offset,

    input  wire [(1<<SLOT_W)-1:0] up_map0,
    input  wire [(1<<SLOT_W)-1:0] up_map1,

    output reg                   ring_found,
    output reg  [SLOT_W-1:0]     ring_slot
);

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

    // ------------------------------------------------------------------------
    // Stage 1: group occupancy and the start word
    // ------------------------------------------------------------------------
    // Both map copies are reduced and read before the copy is chosen, so the
    // choice selects words and not every slot of the map.
    wire [SLOT_W-1:0]  low_mask  = ~({SLOT_W{1'b1}} << size_log);
    wire [SLOT_W-1:0]  start     = base | (offset & low_mask);
    reg  [GROUPS-1:0]  group_any0;
    reg  [GROUPS-1:0]  group_any1;

    always @(*) begin
        for (i = 0; i < GROUPS; i = i + 1) begin
            group_any0[i] = |up_map0[i*WORD_W +: WORD_W];
            group_any1[i] = |up_map1[i*WORD_W +: WORD_W];
        end
    end

    wire [GROUPS-1:0]  group_any_next = copy ? group_any1 : group_any0;
    wire [WORD_W-1:0]  start_word0    = up_map0[start[SLOT_W-1:BIT_W]*WORD_W +: WORD_W];
    wire [WORD_W-1:0]  start_word1    = up_map1[start[SLOT_W-1:BIT_W]*WORD_W +: WORD_W];

    reg [GROUPS-1:0] group_any_reg;
    reg [WORD_W-1:0] start_word_reg;
    reg [SLOT_W-1:0] start_reg;
    reg [3:0]        size1_reg;
    reg              copy1_reg;

    always @(posedge clk) begin
        if (run[0]) begin
            group_any_reg  <= group_any_next;
            start_word_reg <= copy ? start_word1 : start_word0;
            start_reg      <= start;
            size1_reg      <= size_log;
            copy1_reg      <= copy;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2: choose the group
    // ------------------------------------------------------------------------
    wire [GROUP_W-1:0] start_group = start_reg[SLOT_W-1:BIT_W];
    wire [BIT_W-1:0]   start_bit   = start_reg[BIT_W-1:0];
    wire               wide        = size1_reg >= BIT_W;
    wire [WORD_W-1:0]  start_pool  = start_word_reg & pool_bits(start_bit, size1_reg);
    wire               start_high  = |(start_pool & at_or_above(start_bit));
    wire [GROUP_W-1:0] group_keep  = {GROUP_W{1'b1}} << (size1_reg - BIT_W);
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
    reg               found2_reg;
    reg [BIT_W-1:0]   start_bit2_reg;
    reg [3:0]         size2_reg;
    reg               copy2_reg;

    always @(posedge clk) begin
        if (run[1]) begin
            start_bit2_reg <= start_bit;
            size2_reg      <= size1_reg;
            copy2_reg      <= copy1_reg;
            low_bit_reg    <= {BIT_W{1'b0}};
            found2_reg     <= 1'b1;
            if (start_high) begin
                group_reg   <= start_group;
                low_bit_reg <= start_bit;
            end else if (wide && |group_high) begin
                group_reg   <= first_high;
            end else if (wide && |group_pool) begin
                group_reg   <= first_any;
            end else begin
                group_reg   <= start_group;
                found2_reg  <= !wide && |start_pool;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3: fetch and mask the chosen word
    // ------------------------------------------------------------------------
    wire [WORD_W-1:0]  word0     = up_map0[group_reg*WORD_W +: WORD_W];
    wire [WORD_W-1:0]  word1     = up_map1[group_reg*WORD_W +: WORD_W];
    wire [WORD_W-1:0]  word      = copy2_reg ? word1 : word0;

    reg [WORD_W-1:0]  word_reg;
    reg [GROUP_W-1:0] group3_reg;
    reg               found3_reg;

    always @(posedge clk) begin
        if (run[2]) begin
            word_reg   <= word & pool_bits(start_bit2_reg, size2_reg) & at_or_above(low_bit_reg);
            group3_reg <= group_reg;
            found3_reg <= found2_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 4: first set bit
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
        if (run[3]) begin
            ring_found <= found3_reg && |word_reg;
            ring_slot  <= {group3_reg, first_bit};
        end
    end

endmodule
