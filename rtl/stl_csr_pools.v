// ============================================================================
// stl_csr_pools.v : shadow and active pool ranges, overlap check
// ============================================================================
`include "stl_defs.vh"

module stl_csr_pools #(
    parameter SLOT_W = 12,
    parameter POOL_W = 8
) (
    input  wire              clk,
    input  wire              rst,

    input  wire              set_en,
    input  wire [POOL_W-1:0] set_pool,
    input  wire [SLOT_W-1:0] set_base,
    input  wire [3:0]        set_size,

    input  wire              commit_en,
    input  wire [POOL_W-1:0] commit_pool,

    input  wire              query_en,
    input  wire [POOL_W-1:0] query_pool,
    input  wire [SLOT_W-1:0] query_base,
    input  wire [3:0]        query_size,
    output reg               query_set,
    output reg  [SLOT_W-1:0] query_shadow_base,
    output reg  [3:0]        query_shadow_size,
    output reg               query_overlap
);

    localparam N_POOLS = (1 << POOL_W);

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

    always @(posedge clk) begin
        if (rst) begin
            for (p = 0; p < N_POOLS; p = p + 1) begin
                set_reg[p] <= 1'b0;
            end
        end else if (set_en) begin
            set_reg[set_pool] <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (set_en) begin
            base_reg[set_pool] <= set_base;
            mask_reg[set_pool] <= size_mask(set_size);
            size_reg[set_pool] <= set_size;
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
        end else if (commit_en) begin
            active_set_reg[commit_pool] <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (commit_en) begin
            active_base_reg[commit_pool] <= base_reg[commit_pool];
            active_size_reg[commit_pool] <= size_reg[commit_pool];
        end
    end

    // ------------------------------------------------------------------------
    // Overlap against every other pool
    // ------------------------------------------------------------------------
    // Aligned power-of-two ranges overlap exactly when one contains the
    // other, so the bits above the larger size must match.
    reg [N_POOLS-1:0] shadow_hit_reg;
    reg [N_POOLS-1:0] active_hit_reg;
    wire [SLOT_W-1:0] query_mask = size_mask(query_size);

    genvar q;
    generate
        for (q = 0; q < N_POOLS; q = q + 1) begin : g_hit
            localparam [POOL_W-1:0] POOL_ID = q;

            always @(posedge clk) begin
                if (query_en) begin
                    shadow_hit_reg[q] <= set_reg[q] && (query_pool != POOL_ID) &&
                                         (((query_base ^ base_reg[q]) & ~(query_mask | mask_reg[q])) ==
                                          {SLOT_W{1'b0}});
                    active_hit_reg[q] <= active_set_reg[q] && (query_pool != POOL_ID) &&
                                         (((query_base ^ active_base_reg[q]) &
                                           ~(query_mask | size_mask(active_size_reg[q]))) ==
                                          {SLOT_W{1'b0}});
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (query_en) begin
            query_set         <= set_reg[query_pool];
            query_shadow_base <= base_reg[query_pool];
            query_shadow_size <= size_reg[query_pool];
        end
    end

    always @(posedge clk) begin
        query_overlap <= |{shadow_hit_reg, active_hit_reg};
    end

endmodule
