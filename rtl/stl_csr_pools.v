// ============================================================================
// stl_csr_pools.v : shadow and active pool ranges, overlap check
// ============================================================================
`include "stl_defs.vh"

module stl_csr_pools #(
    parameter SLOT_W = 12,
    parameter POOL_W = 8
) (
    input  wire                               clk,
    input  wire                               rst,

    // Pool, base and size fields of the command, one copy per group of pools
    input  wire [`STL_POOL_COPIES*POOL_W-1:0] pool_copy,
    input  wire [`STL_POOL_COPIES*SLOT_W-1:0] base_copy,
    input  wire [`STL_POOL_COPIES*4-1:0]      size_copy,

    input  wire                               set_en,
    input  wire                               commit_en,

    output reg                                query_set,
    output reg  [SLOT_W-1:0]                  query_shadow_base,
    output reg  [3:0]                         query_shadow_size,
    output reg                                query_overlap
);

    localparam N_POOLS = (1 << POOL_W);
    localparam COPIES  = `STL_POOL_COPIES;

    // ------------------------------------------------------------------------
    // Shadow ranges
    // ------------------------------------------------------------------------
    reg              set_reg  [0:N_POOLS-1];
    reg [SLOT_W-1:0] base_reg [0:N_POOLS-1];
    reg [SLOT_W-1:0] mask_reg [0:N_POOLS-1];
    reg [3:0]        size_reg [0:N_POOLS-1];

    // Low bits covered by a range of 2^size slots
    function [SLOT_W-1:0] size_mask;
        input [3:0] size;
        begin
            size_mask = ~({SLOT_W{1'b1}} << size);
        end
    endfunction

    integer p;

    // ------------------------------------------------------------------------
    // Command fields seen by each pool
    // ------------------------------------------------------------------------
    // POOL_SET, EPOCH_COMMIT and the range query all name the command's own
    // pool and range, so one set of fields serves them. Pool q reads the
    // copy of its group.
    wire [N_POOLS*POOL_W-1:0] pool_of;
    wire [N_POOLS*SLOT_W-1:0] base_of;
    wire [N_POOLS*SLOT_W-1:0] mask_of;
    wire [N_POOLS*4-1:0]      size_of;

    genvar q;
    generate
        for (q = 0; q < N_POOLS; q = q + 1) begin : g_field
            localparam GROUP = q * COPIES / N_POOLS;

            assign pool_of[q*POOL_W +: POOL_W] = pool_copy[GROUP*POOL_W +: POOL_W];
            assign base_of[q*SLOT_W +: SLOT_W] = base_copy[GROUP*SLOT_W +: SLOT_W];
            assign size_of[q*4 +: 4]           = size_copy[GROUP*4 +: 4];
            assign mask_of[q*SLOT_W +: SLOT_W] = size_mask(size_copy[GROUP*4 +: 4]);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Pool strobes
    // ------------------------------------------------------------------------
    // POOL_SET and EPOCH_COMMIT are written one clock after the engine asks,
    // by a registered strobe of each pool, so no enable net loads every
    // range register. The engine holds the command until then.
    reg  [N_POOLS-1:0] set_hit_reg;
    reg  [N_POOLS-1:0] commit_hit_reg;

    generate
        for (q = 0; q < N_POOLS; q = q + 1) begin : g_strobe
            localparam [POOL_W-1:0] POOL_ID = q;

            always @(posedge clk) begin
                if (rst) begin
                    set_hit_reg[q]    <= 1'b0;
                    commit_hit_reg[q] <= 1'b0;
                end else begin
                    set_hit_reg[q]    <= set_en && (pool_of[q*POOL_W +: POOL_W] == POOL_ID);
                    commit_hit_reg[q] <= commit_en && (pool_of[q*POOL_W +: POOL_W] == POOL_ID);
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            for (p = 0; p < N_POOLS; p = p + 1) begin
                set_reg[p] <= 1'b0;
            end
        end else begin
            for (p = 0; p < N_POOLS; p = p + 1) begin
                if (set_hit_reg[p]) begin
                    set_reg[p] <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (p = 0; p < N_POOLS; p = p + 1) begin
            if (set_hit_reg[p]) begin
                base_reg[p] <= base_of[p*SLOT_W +: SLOT_W];
                mask_reg[p] <= mask_of[p*SLOT_W +: SLOT_W];
                size_reg[p] <= size_of[p*4 +: 4];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Active ranges
    // ------------------------------------------------------------------------
    // A commit makes the shadow range active. The engine runs one command at
    // a time, so the shadow range cannot change while the commit runs.
    reg              active_set_reg  [0:N_POOLS-1];
    reg [SLOT_W-1:0] active_base_reg [0:N_POOLS-1];
    reg [3:0]        active_size_reg [0:N_POOLS-1];

    always @(posedge clk) begin
        if (rst) begin
            for (p = 0; p < N_POOLS; p = p + 1) begin
                active_set_reg[p] <= 1'b0;
            end
        end else begin
            for (p = 0; p < N_POOLS; p = p + 1) begin
                if (commit_hit_reg[p]) begin
                    active_set_reg[p] <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (p = 0; p < N_POOLS; p = p + 1) begin
            if (commit_hit_reg[p]) begin
                active_base_reg[p] <= base_reg[p];
                active_size_reg[p] <= size_reg[p];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Overlap against every other pool
    // ------------------------------------------------------------------------
    // Aligned power-of-two ranges overlap exactly when one contains the
    // other, so the bits above the larger size must match.
    reg [N_POOLS-1:0] shadow_hit_reg;
    reg [N_POOLS-1:0] active_hit_reg;

    // The query registers take no enable, to keep the engine state off
    // their 512 flops. Their inputs hold still while a command runs.
    generate
        for (q = 0; q < N_POOLS; q = q + 1) begin : g_hit
            localparam [POOL_W-1:0] POOL_ID = q;

            wire [POOL_W-1:0] query_pool = pool_of[q*POOL_W +: POOL_W];
            wire [SLOT_W-1:0] query_base = base_of[q*SLOT_W +: SLOT_W];
            wire [SLOT_W-1:0] query_mask = mask_of[q*SLOT_W +: SLOT_W];

            always @(posedge clk) begin
                shadow_hit_reg[q] <= set_reg[q] && (query_pool != POOL_ID) &&
                                     (((query_base ^ base_reg[q]) & ~(query_mask | mask_reg[q])) ==
                                      {SLOT_W{1'b0}});
                active_hit_reg[q] <= active_set_reg[q] && (query_pool != POOL_ID) &&
                                     (((query_base ^ active_base_reg[q]) &
                                       ~(query_mask | size_mask(active_size_reg[q]))) ==
                                      {SLOT_W{1'b0}});
            end
        end
    endgenerate

    // Range of the named pool, read through its decoded strobe rather than
    // a mux tree whose low select bit would load thousands of cells. Each
    // strobe decodes the pool field copy of its group, so the masked ranges
    // are ORed bit by bit in reduction trees.
    localparam PICK_W = 1 + SLOT_W + 4;

    wire [N_POOLS*PICK_W-1:0] pick_word;
    wire [PICK_W-1:0]         pick;

    genvar b;
    genvar r;
    generate
        for (q = 0; q < N_POOLS; q = q + 1) begin : g_pick
            localparam [POOL_W-1:0] POOL_ID = q;

            wire strobe = (pool_of[q*POOL_W +: POOL_W] == POOL_ID);

            assign pick_word[q*PICK_W +: PICK_W] = {set_reg[q], base_reg[q], size_reg[q]} &
                                                   {PICK_W{strobe}};
        end

        for (b = 0; b < PICK_W; b = b + 1) begin : g_pick_bit
            wire [N_POOLS-1:0] column;

            for (r = 0; r < N_POOLS; r = r + 1) begin : g_row
                assign column[r] = pick_word[r*PICK_W + b];
            end

            assign pick[b] = |column;
        end
    endgenerate

    always @(posedge clk) begin
        {query_set, query_shadow_base, query_shadow_size} <= pick;
    end

    always @(posedge clk) begin
        query_overlap <= |{shadow_hit_reg, active_hit_reg};
    end

endmodule
