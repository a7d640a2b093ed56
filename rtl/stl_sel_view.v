// ============================================================================
// stl_sel_view.v : selector L15 stage, table view after merge
// ============================================================================
`include "stl_defs.vh"

module stl_sel_view #(
    parameter SLOT_W = `STL_DEF_SLOT_W
) (
    input  wire                                      clk,
    input  wire                                      rst,

    input  wire                                      in_valid,
    input  wire [`STL_VIEW_COPIES-1:0]               in_valid_copy,
    input  wire [`STL_CTX_W-1:0]                     in_ctx,
    input  wire                                      in_need_sel,
    input  wire [2:0]                                in_sel_status,
    input  wire [SLOT_W-1:0]                         in_sel_slot,
    input  wire [(1<<SLOT_W)-1:0]                    keep_map0,
    input  wire [(1<<SLOT_W)-1:0]                    keep_map1,

    input  wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       view_way_data,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_hit,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_corr,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_lost,
    input  wire [`STL_LOC_WAYS-1:0]                  view_way_stored,
    input  wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] view_way_syndrome,
    input  wire [1:0]                                view_key_eq,
    input  wire [1:0]                                view_bkt_a_eq,
    input  wire [1:0]                                view_bkt_b_eq,
    input  wire [`STL_STASH*`STL_ENT_W-1:0]          view_stash,
    input  wire                                      view_inject_corr,
    input  wire                                      view_inject_lost,
    input  wire                                      view_inject_stored,
    input  wire [`STL_ENT_CHECK_W-1:0]               view_inject_syndrome,

    input  wire [`STL_LOC_N-1:0]                     wb_new,
    input  wire [`STL_ENT_W-1:0]                     wb_entry,
    input  wire [`STL_LOC_N-1:0]                     wb_inv,
    input  wire                                      wb_restamp,
    input  wire [`STL_LOC_WAYS-1:0]                  wb_scrub,
    input  wire [`STL_LOC_WAYS*`STL_ENT_W-1:0]       wb_scrub_data,

    output reg                                       out_valid,
    output wire [`STL_CTX_W-1:0]                     out_ctx,
    output wire                                      out_need_sel,
    output wire [2:0]                                out_sel_status,
    output wire [SLOT_W-1:0]                         out_sel_slot,
    output wire [1:0]                                out_sel_keep,
    output wire [`STL_LOC_N*`STL_ENT_W-1:0]          out_entry,
    output wire [`STL_LOC_N-1:0]                     out_hit,
    output wire [`STL_LOC_WAYS-1:0]                  out_corr,
    output wire [`STL_LOC_WAYS-1:0]                  out_lost,
    output wire [`STL_LOC_WAYS-1:0]                  out_stored,
    output wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] out_syndrome,
    output wire [`STL_LOC_N*`STL_TICK_W-1:0]         out_age,
    output wire [`STL_LOC_N*`STL_FTICK_W-1:0]        out_flowlet_age,
    output wire [`STL_TICK_W-1:0]                    out_age_new,
    output wire [`STL_FTICK_W-1:0]                   out_flowlet_age_new,
    output wire                                      out_key_eq,
    output wire                                      out_bkt_a_eq,
    output wire                                      out_bkt_b_eq
);

    localparam WAYS    = `STL_LOC_WAYS;
    localparam STASH   = `STL_STASH;
    localparam LOCS    = `STL_LOC_N;
    localparam ENT_W   = `STL_ENT_W;
    localparam CHK_W   = `STL_ENT_CHECK_W;
    localparam TICK_W  = `STL_TICK_W;
    localparam FTICK_W = `STL_FTICK_W;

    wire [TICK_W-1:0]  tick  = in_ctx[`STL_CTX_TICK];
    wire [FTICK_W-1:0] ftick = in_ctx[`STL_CTX_FTICK];

    // ------------------------------------------------------------------------
    // Ways, with the write of two ahead
    // ------------------------------------------------------------------------
    wire [WAYS*ENT_W-1:0] way_data;
    wire [WAYS-1:0]       way_hit;
    wire [WAYS-1:0]       way_corr;
    wire [WAYS-1:0]       way_lost;
    wire [WAYS-1:0]       way_stored;
    wire [WAYS*CHK_W-1:0] way_syndrome;

    stl_ftab_merge u_merge (
        .in_data        (view_way_data),
        .in_hit         (view_way_hit),
        .in_corr        (view_way_corr),
        .in_lost        (view_way_lost),
        .in_stored      (view_way_stored),
        .in_syndrome    (view_way_syndrome),
        .key_eq         (view_key_eq[1]),
        .bkt_a_eq       (view_bkt_a_eq[1]),
        .bkt_b_eq       (view_bkt_b_eq[1]),
        .wb_new         (wb_new[WAYS-1:0]),
        .wb_entry       (wb_entry),
        .wb_inject_corr (view_inject_corr),
        .wb_inject_lost (view_inject_lost),
        .wb_inject_stored (view_inject_stored),
        .wb_syndrome    (view_inject_syndrome),
        .wb_inv         (wb_inv[WAYS-1:0]),
        .wb_scrub       (wb_scrub),
        .wb_scrub_data  (wb_scrub_data),
        .out_data       (way_data),
        .out_hit        (way_hit),
        .out_corr       (way_corr),
        .out_lost       (way_lost),
        .out_stored     (way_stored),
        .out_syndrome   (way_syndrome)
    );

    // ------------------------------------------------------------------------
    // Stash, read again from its flops
    // ------------------------------------------------------------------------
    // The flops hold every write up to three ahead, and the write of two
    // ahead is being made in this clock, so it is applied here. A restamp
    // keeps the entry's key, so its hit comes from the stored key.
    reg [STASH*ENT_W-1:0] stash_data;
    reg [STASH-1:0]       stash_hit;
    reg [ENT_W-1:0]       stash_entry;

    integer entry;
    always @(*) begin
        for (entry = 0; entry < STASH; entry = entry + 1) begin
            stash_entry = view_stash[entry*ENT_W +: ENT_W];
            stash_hit[entry] = stash_entry[`STL_ENT_VALID] &&
                               (stash_entry[`STL_ENT_FP] == in_ctx[`STL_CTX_FP]);
            if (wb_new[`STL_LOC_STASH_LSB+entry]) begin
                stash_entry = wb_entry;
                if (!wb_restamp) begin
                    stash_hit[entry] = view_key_eq[1];
                end
            end else if (wb_inv[`STL_LOC_STASH_LSB+entry]) begin
                stash_entry      = {ENT_W{1'b0}};
                stash_hit[entry] = 1'b0;
            end
            stash_data[entry*ENT_W +: ENT_W] = stash_entry;
        end
    end

    // ------------------------------------------------------------------------
    // Ages of each location
    // ------------------------------------------------------------------------
    // The flowlet age is taken here beside the key compare, so the selector
    // is left with the compare against the gap.
    wire [LOCS*ENT_W-1:0] loc_entry = {stash_data, way_data};
    wire [LOCS-1:0]       loc_hit   = {stash_hit, way_hit};

    reg  [LOCS*TICK_W-1:0]  age;
    reg  [LOCS*FTICK_W-1:0] flowlet_age;
    // Only the stamps are read here
    // verilator lint_off UNUSEDSIGNAL
    reg  [ENT_W-1:0]        one_entry;
    // verilator lint_on UNUSEDSIGNAL

    integer location;
    always @(*) begin
        for (location = 0; location < LOCS; location = location + 1) begin
            one_entry = loc_entry[location*ENT_W +: ENT_W];
            age[location*TICK_W +: TICK_W]           = tick - one_entry[`STL_ENT_TICK];
            flowlet_age[location*FTICK_W +: FTICK_W] = ftick - one_entry[`STL_ENT_FSTAMP];
        end
    end

    // Ages of the entry that the operation one ahead may write, which holds
    // that operation's own ticks
    wire [TICK_W-1:0]  ahead_tick  = out_ctx[`STL_CTX_TICK];
    wire [FTICK_W-1:0] ahead_ftick = out_ctx[`STL_CTX_FTICK];

    // Keep bits of the member that the operation may write, the record's
    // member for a sync op
    // verilator lint_off UNUSEDSIGNAL
    wire [`STL_SLOT_MAX_W-1:0] sync_member = in_ctx[`STL_CTX_SYNC_MEMBER];
    // verilator lint_on UNUSEDSIGNAL
    wire [SLOT_W-1:0] keep_slot = in_ctx[`STL_CTX_SYNC] ? sync_member[SLOT_W-1:0] : in_sel_slot;

    // ------------------------------------------------------------------------
    // L15 register
    // ------------------------------------------------------------------------
    localparam L15_W   = `STL_CTX_W + 1 + 3 + SLOT_W + 2 + LOCS*ENT_W + LOCS +
                         3*WAYS + WAYS*CHK_W + LOCS*TICK_W + LOCS*FTICK_W + TICK_W + FTICK_W + 3;
    localparam COPIES  = `STL_VIEW_COPIES;
    localparam GROUP_W = (L15_W + COPIES - 1) / COPIES;

    wire [L15_W-1:0] l15_next;
    wire [L15_W-1:0] l15_reg;

    assign l15_next = {in_ctx,
                       in_need_sel,
                       in_sel_status,
                       in_sel_slot,
                       keep_map1[keep_slot],
                       keep_map0[keep_slot],
                       loc_entry,
                       loc_hit,
                       way_corr,
                       way_lost,
                       way_stored,
                       way_syndrome,
                       age,
                       flowlet_age,
                       tick - ahead_tick,
                       ftick - ahead_ftick,
                       view_key_eq[0],
                       view_bkt_a_eq[0],
                       view_bkt_b_eq[0]};

    always @(posedge clk) begin
        if (rst) begin
            out_valid <= 1'b0;
        end else begin
            out_valid <= in_valid;
        end
    end

    // Each group of about a hundred flops loads under its own copy of the
    // valid bit, so no enable net reaches the whole register.
    genvar group;
    generate
        for (group = 0; group < COPIES; group = group + 1) begin : g_group
            localparam LSB   = group * GROUP_W;
            localparam WIDTH = (LSB + GROUP_W > L15_W) ? L15_W - LSB : GROUP_W;

            reg [WIDTH-1:0] group_reg;

            always @(posedge clk) begin
                if (in_valid_copy[group]) begin
                    group_reg <= l15_next[LSB +: WIDTH];
                end
            end

            assign l15_reg[LSB +: WIDTH] = group_reg;
        end
    endgenerate

    assign {out_ctx,
            out_need_sel,
            out_sel_status,
            out_sel_slot,
            out_sel_keep,
            out_entry,
            out_hit,
            out_corr,
            out_lost,
            out_stored,
            out_syndrome,
            out_age,
            out_flowlet_age,
            out_age_new,
            out_flowlet_age_new,
            out_key_eq,
            out_bkt_a_eq,
            out_bkt_b_eq} = l15_reg;

endmodule
