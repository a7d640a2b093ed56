// ============================================================================
// stl_ingress.v : lookup port, descriptor read, hashes and scan insertion
// ============================================================================
`include "stl_defs.vh"

module stl_ingress #(
    parameter HAS_FTAB = `STL_DEF_HAS_FTAB,
    // Slot width is kept for a uniform parameter set and not used here
    // verilator lint_off UNUSEDPARAM
    parameter SLOT_W   = `STL_DEF_SLOT_W,
    // verilator lint_on UNUSEDPARAM
    parameter POOL_W   = `STL_DEF_POOL_W,
    parameter BKT_W    = `STL_DEF_BKT_W
) (
    input  wire                       clk,
    input  wire                       rst,

    input  wire                       s_lookup_tvalid,
    output wire                       s_lookup_tready,
    input  wire [`STL_LK_W-1:0]       s_lookup_tdata,

    input  wire                       init_done,
    output wire                       ingress_init_done,
    input  wire                       credit_ok,

    input  wire [`STL_TICK_W-1:0]     tick,
    input  wire [`STL_FTICK_W-1:0]    ftick,
    input  wire [15:0]                scan_interval,
    input  wire [15:0]                scan_force,

    input  wire                       cfg_valid,
    input  wire [`STL_CFG_KIND_W-1:0] cfg_kind,
    input  wire                       cfg_copy,
    input  wire [`STL_CFG_ADDR_W-1:0] cfg_addr,
    input  wire [`STL_CFG_DATA_W-1:0] cfg_data,

    input  wire                       scan_req_valid,
    input  wire [BKT_W-1:0]           scan_req_index,
    input  wire [`STL_SCAN_FLAGS_W-1:0] scan_req_flags,
    input  wire                       scan_block,
    output wire                       scan_grant,

    input  wire                       slot_block,
    input  wire                       walk_running,
    input  wire [15:0]                walk_intvl,
    input  wire                       lookup_hold,

    input  wire                       sop_valid,
    output wire                       sop_ready,
    input  wire [`STL_SOP_W-1:0]      sop_data,

    output wire                       lookup_accept,
    output wire                       out_valid,
    output wire [`STL_LOC_WAYS-1:0]   out_ram_valid,
    output wire [`STL_CTX_W-1:0]      out_ctx
);

    localparam KEY_W  = `STL_KEY_W;
    localparam DESC_W = `STL_DESC_W;

    // ------------------------------------------------------------------------
    // Initialization sweep
    // ------------------------------------------------------------------------
    reg [POOL_W-1:0] sweep_pool_reg;
    reg              init_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            sweep_pool_reg <= {POOL_W{1'b0}};
            init_done_reg  <= 1'b0;
        end else if (!init_done_reg) begin
            sweep_pool_reg <= sweep_pool_reg + 1'b1;
            if (&sweep_pool_reg) begin
                init_done_reg <= 1'b1;
            end
        end
    end

    assign ingress_init_done = init_done_reg;

    // ------------------------------------------------------------------------
    // Forced scan slots
    // ------------------------------------------------------------------------
    // The slot is decided one clock ahead into force_reg so that
    // s_lookup_tready is driven from registers. A scan op issued at the
    // deciding edge is known only from this clock's handshake, so scan_take
    // enters force_next directly. quiet_reg saturates.
    //
    // A running walk forces its own slots at its own spacing. No slot is
    // forced while the scanner is blocked, or while the walk gate could
    // close before the slot, because a forced slot must carry a scan op.
    wire force_slot;
    wire scan_take;
    wire sop_take;

    generate
        if (HAS_FTAB != 0) begin : g_force
            localparam SPACING = `STL_SCAN_SPACING;

            reg        on_reg;
            reg [15:0] span_reg;
            reg        armed_reg;
            reg [15:0] threshold_reg;
            reg [15:0] quiet_reg;
            reg        force_reg;
            reg        force_walk_reg;
            reg [15:0] walk_threshold_reg;

            // Slots are at least nine clocks apart, the least spacing of
            // any two scan ops.
            wire [15:0] larger     = (scan_interval > scan_force) ? scan_interval : scan_force;
            wire [15:0] span       = (larger > SPACING) ? larger : SPACING;
            wire        scan_force_due = armed_reg && !walk_running && (quiet_reg >= threshold_reg);
            wire        walk_force_due = walk_running && (quiet_reg >= walk_threshold_reg);
            wire        force_next     = init_done && !scan_take && !scan_block && !slot_block &&
                                         (scan_force_due || walk_force_due);

            always @(posedge clk) begin
                if (rst) begin
                    on_reg        <= 1'b0;
                    span_reg      <= 16'd0;
                    armed_reg     <= 1'b0;
                    threshold_reg <= 16'd0;
                    quiet_reg     <= 16'hFFFF;
                    force_reg     <= 1'b0;
                    force_walk_reg <= 1'b0;
                    walk_threshold_reg <= SPACING - 16'd2;
                end else begin
                    on_reg        <= (scan_interval != 16'd0) && (scan_force != 16'd0);
                    span_reg      <= span;
                    armed_reg     <= on_reg;
                    threshold_reg <= span_reg - 16'd2;
                    force_reg     <= force_next;
                    force_walk_reg <= walk_running;
                    walk_threshold_reg <= (walk_intvl > SPACING) ? walk_intvl - 16'd2 :
                                                                   SPACING - 16'd2;

                    if (scan_take) begin
                        quiet_reg <= 16'd0;
                    end else if (quiet_reg != 16'hFFFF) begin
                        quiet_reg <= quiet_reg + 16'd1;
                    end
                end
            end

            // A slot decided for a walk that has ended since is not taken
            assign force_slot = force_reg && !(force_walk_reg && !walk_running);
        end else begin : g_no_force
            wire unused_force = &{1'b0, scan_interval, scan_force, walk_running, slot_block,
                                  walk_intvl};

            assign force_slot = 1'b0;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Acceptance, sync ops and scan grant
    // ------------------------------------------------------------------------
    // A clock goes to a lookup, else to a sync op, else to the scanner. A
    // forced slot blocks lookups and sync ops alike.
    wire accept;

    assign s_lookup_tready = !rst && init_done && credit_ok && !force_slot && !lookup_hold;
    assign accept          = s_lookup_tvalid && s_lookup_tready;
    assign sop_ready       = (HAS_FTAB != 0) && !rst && init_done && !force_slot && !accept;
    assign sop_take        = sop_valid && sop_ready;
    assign scan_take       = (HAS_FTAB != 0) && !rst && init_done && !scan_block &&
                             (scan_req_valid || force_slot) && !accept && !sop_take;

    assign lookup_accept = accept;
    assign scan_grant    = scan_take;

    // ------------------------------------------------------------------------
    // L0 input register
    // ------------------------------------------------------------------------
    wire       is_tcp = (s_lookup_tdata[`STL_LK_PROTO] == `STL_PROTO_TCP);
    wire [7:0] flags  = s_lookup_tdata[`STL_LK_FLAGS];

    reg                    l0_valid_reg;
    reg                    l0_scan_reg;
    reg                    l0_fin_reg;
    reg                    l0_syn_reg;
    reg                    l0_rst_reg;
    reg  [`STL_SEQ_W-1:0]  l0_seq_reg;
    reg  [KEY_W-1:0]       l0_key_reg;
    reg  [`STL_SEQ_W-1:0]  seq_reg;
    reg  [`STL_TICK_W-1:0] l0_tick_reg;

    always @(posedge clk) begin
        if (rst) begin
            l0_valid_reg <= 1'b0;
            l0_scan_reg  <= 1'b0;
            seq_reg      <= {`STL_SEQ_W{1'b0}};
        end else begin
            l0_valid_reg <= accept || scan_take || sop_take;
            l0_scan_reg  <= scan_take || sop_take;
            if (accept) begin
                seq_reg <= seq_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (accept || scan_take || sop_take) begin
            l0_tick_reg <= tick;
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            l0_key_reg <= s_lookup_tdata[`STL_LK_KEY];
            l0_seq_reg <= seq_reg;
            l0_fin_reg <= is_tcp && flags[`STL_TCP_FIN];
            l0_syn_reg <= is_tcp && flags[`STL_TCP_SYN];
            l0_rst_reg <= is_tcp && flags[`STL_TCP_RST];
        end
    end

    wire                        l0_lookup = l0_valid_reg && !l0_scan_reg;
    wire [`STL_POOL_MAX_W-1:0]  l0_pool   = l0_key_reg[`STL_LK_POOL];
    wire                        l0_pool_fits;

    // Pool numbers past 2^POOL_W have no descriptor row
    generate
        if (POOL_W < `STL_POOL_MAX_W) begin : g_pool_check
            assign l0_pool_fits = (l0_pool[`STL_POOL_MAX_W-1:POOL_W] == 0);
        end else begin : g_pool_all
            assign l0_pool_fits = 1'b1;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Active descriptors
    // ------------------------------------------------------------------------
    wire              desc_cfg = cfg_valid && (cfg_kind == `STL_CFG_DESC);
    wire              desc_wr_en;
    wire [POOL_W-1:0] desc_wr_addr;
    wire [DESC_W-1:0] desc_wr_data;
    wire [DESC_W-1:0] desc;

    assign desc_wr_en   = !init_done_reg || desc_cfg;
    assign desc_wr_addr = init_done_reg ? cfg_addr[POOL_W-1:0] : sweep_pool_reg;
    assign desc_wr_data = init_done_reg ? cfg_data[DESC_W-1:0] : {DESC_W{1'b0}};

    stl_ram_1r1w #(
        .WIDTH  (DESC_W),
        .ADDR_W (POOL_W)
    ) u_desc_ram (
        .clk     (clk),
        .wr_en   (desc_wr_en),
        .wr_addr (desc_wr_addr),
        .wr_data (desc_wr_data),
        .rd_en   (l0_lookup),
        .rd_addr (l0_pool[POOL_W-1:0]),
        .rd_data (desc)
    );

    // ------------------------------------------------------------------------
    // Hashes
    // ------------------------------------------------------------------------
    wire [`STL_FP_W-1:0] fp;
    wire [31:0]          bucket_a;
    wire [31:0]          bucket_b;

    stl_hash #(
        .WIDTH (`STL_FP_W),
        .POLY  (`STL_POLY_FP)
    ) u_hash_fp (
        .clk  (clk),
        .load (l0_lookup),
        .key  (l0_key_reg),
        .hash (fp)
    );

    stl_hash #(
        .WIDTH (32),
        .POLY  ({32'd0, `STL_POLY_BKT_A})
    ) u_hash_a (
        .clk  (clk),
        .load (l0_lookup),
        .key  (l0_key_reg),
        .hash (bucket_a)
    );

    stl_hash #(
        .WIDTH (32),
        .POLY  ({32'd0, `STL_POLY_BKT_B})
    ) u_hash_b (
        .clk  (clk),
        .load (l0_lookup),
        .key  (l0_key_reg),
        .hash (bucket_b)
    );

    // ------------------------------------------------------------------------
    // L1 register
    // ------------------------------------------------------------------------
    reg                        l1_valid_reg;
    reg                        l1_scan_reg;
    reg                        l1_fin_reg;
    reg                        l1_syn_reg;
    reg                        l1_rst_reg;
    reg  [`STL_SEQ_W-1:0]      l1_seq_reg;
    reg  [`STL_POOL_MAX_W-1:0] l1_pool_reg;
    reg                        l1_pool_fits_reg;
    reg  [`STL_TICK_W-1:0]     l1_tick_reg;
    reg  [`STL_FTICK_W-1:0]    l1_ftick_reg;

    always @(posedge clk) begin
        if (rst) begin
            l1_valid_reg <= 1'b0;
        end else begin
            l1_valid_reg <= l0_valid_reg;
        end
    end

    // The flowlet tick of stl_age runs one clock late, so it is taken here,
    // one clock after acceptance, rather than with the aging tick in L0.
    always @(posedge clk) begin
        if (l0_valid_reg) begin
            l1_scan_reg      <= l0_scan_reg;
            l1_fin_reg       <= l0_fin_reg;
            l1_syn_reg       <= l0_syn_reg;
            l1_rst_reg       <= l0_rst_reg;
            l1_seq_reg       <= l0_seq_reg;
            l1_pool_reg      <= l0_pool;
            l1_pool_fits_reg <= l0_pool_fits;
            l1_tick_reg      <= l0_tick_reg;
            l1_ftick_reg     <= ftick;
        end
    end

    // ------------------------------------------------------------------------
    // Scan index, scan flags and sync op
    // ------------------------------------------------------------------------
    wire [BKT_W-1:0]              l1_index;
    wire [`STL_SCAN_FLAGS_W-1:0]  l1_flags;
    wire                          l1_sync;
    wire [`STL_SOP_W-1:0]         l1_sop;

    generate
        if (HAS_FTAB != 0) begin : g_scan_index
            reg [BKT_W-1:0]             l0_index_reg;
            reg [BKT_W-1:0]             l1_index_reg;
            reg [`STL_SCAN_FLAGS_W-1:0] l0_flags_reg;
            reg [`STL_SCAN_FLAGS_W-1:0] l1_flags_reg;
            reg                         l0_sync_reg;
            reg                         l1_sync_reg;
            reg [`STL_SOP_W-1:0]        l0_sop_reg;
            reg [`STL_SOP_W-1:0]        l1_sop_reg;

            // The bucket is the low BKT_W bits of the location's index
            // verilator lint_off UNUSEDSIGNAL
            wire [`STL_SLOC_W-1:0]      sop_loc   = sop_data[`STL_SOP_LOC];
            wire [`STL_BKT_MAX_W-1:0]   sop_field = sop_loc[`STL_SLOC_INDEX];
            // verilator lint_on UNUSEDSIGNAL
            wire [BKT_W-1:0]            sop_index = sop_field[BKT_W-1:0];

            always @(posedge clk) begin
                if (rst) begin
                    l0_sync_reg <= 1'b0;
                end else if (accept || scan_take || sop_take) begin
                    l0_sync_reg <= sop_take;
                end
            end

            always @(posedge clk) begin
                if (scan_take || sop_take) begin
                    l0_index_reg <= scan_take ? scan_req_index : sop_index;
                    l0_flags_reg <= scan_take ? scan_req_flags : {`STL_SCAN_FLAGS_W{1'b0}};
                end
                if (sop_take) begin
                    l0_sop_reg <= sop_data;
                end
                if (l0_valid_reg) begin
                    l1_index_reg <= l0_index_reg;
                    l1_flags_reg <= l0_flags_reg;
                    l1_sync_reg  <= l0_sync_reg;
                    l1_sop_reg   <= l0_sop_reg;
                end
            end

            assign l1_index = l1_index_reg;
            assign l1_flags = l1_flags_reg;
            assign l1_sync  = l1_sync_reg;
            assign l1_sop   = l1_sop_reg;
        end else begin : g_no_scan_index
            wire unused_sync = &{1'b0, sop_valid, sop_data, scan_req_flags, scan_block};

            assign l1_index = {BKT_W{1'b0}};
            assign l1_flags = {`STL_SCAN_FLAGS_W{1'b0}};
            assign l1_sync  = 1'b0;
            assign l1_sop   = {`STL_SOP_W{1'b0}};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // L2 context
    // ------------------------------------------------------------------------
    wire [`STL_BKT_MAX_W-1:0] scan_bucket;
    wire [`STL_BKT_MAX_W-1:0] bucket_a_index;
    wire [`STL_BKT_MAX_W-1:0] bucket_b_index;

    generate
        if (BKT_W < `STL_BKT_MAX_W) begin : g_bucket_pad
            assign scan_bucket    = {{(`STL_BKT_MAX_W - BKT_W){1'b0}}, l1_index};
            assign bucket_a_index = {{(`STL_BKT_MAX_W - BKT_W){1'b0}}, bucket_a[BKT_W-1:0]};
            assign bucket_b_index = {{(`STL_BKT_MAX_W - BKT_W){1'b0}}, bucket_b[BKT_W-1:0]};
        end else begin : g_bucket_full
            assign scan_bucket    = l1_index;
            assign bucket_a_index = bucket_a[BKT_W-1:0];
            assign bucket_b_index = bucket_b[BKT_W-1:0];
        end
    endgenerate

    // Flowlet mode and both ticks exist only with the flow table
    wire                    l1_pool_valid = desc[`STL_DESC_VALID] && l1_pool_fits_reg;
    wire [`STL_GAP_W-1:0]   l1_gap        = (HAS_FTAB != 0) && l1_pool_valid ? desc[`STL_DESC_GAP] :
                                                                               {`STL_GAP_W{1'b0}};
    wire [`STL_TICK_W-1:0]  l1_tick       = (HAS_FTAB != 0) ? l1_tick_reg : {`STL_TICK_W{1'b0}};
    wire [`STL_FTICK_W-1:0] l1_ftick      = (HAS_FTAB != 0) ? l1_ftick_reg : {`STL_FTICK_W{1'b0}};

    // Only the way, sub and stash fields of a sync op's location are read here
    // verilator lint_off UNUSEDSIGNAL
    wire [`STL_SLOC_W-1:0] l1_sync_loc   = l1_sop[`STL_SOP_LOC];
    // verilator lint_on UNUSEDSIGNAL
    wire [`STL_SF_W-1:0]   l1_sync_state = l1_sop[`STL_SOP_STATE];

    reg [`STL_CTX_W-1:0] ctx_next;

    always @(*) begin
        ctx_next = {`STL_CTX_W{1'b0}};
        ctx_next[`STL_CTX_SCAN]  = l1_scan_reg;
        ctx_next[`STL_CTX_TICK]  = l1_tick;
        ctx_next[`STL_CTX_FTICK] = l1_ftick;
        if (l1_scan_reg) begin
            ctx_next[`STL_CTX_BKT_A]      = scan_bucket;
            ctx_next[`STL_CTX_BKT_B]      = scan_bucket;
            ctx_next[`STL_CTX_SCAN_FLAGS] = l1_flags;
            if (l1_sync) begin
                ctx_next[`STL_CTX_SYNC]         = 1'b1;
                ctx_next[`STL_CTX_SYNC_STASH]   = l1_sync_loc[`STL_SLOC_STASH];
                ctx_next[`STL_CTX_SYNC_SUB]     = l1_sync_loc[`STL_SLOC_SUB];
                ctx_next[`STL_CTX_SYNC_WAY]     = l1_sync_loc[`STL_SLOC_WAY];
                ctx_next[`STL_CTX_SYNC_VALID]   = l1_sync_state[`STL_SF_VALID];
                ctx_next[`STL_CTX_SYNC_CLOSING] = l1_sync_state[`STL_SF_CLOSING];
                ctx_next[`STL_CTX_SYNC_MEMBER]  = l1_sync_state[`STL_SF_MEMBER];
                ctx_next[`STL_CTX_FP]           = l1_sync_state[`STL_SF_FP];
            end
        end else begin
            ctx_next[`STL_CTX_FIN]       = l1_fin_reg;
            ctx_next[`STL_CTX_RST]       = l1_rst_reg;
            ctx_next[`STL_CTX_SYN]       = l1_syn_reg;
            ctx_next[`STL_CTX_SEQ]       = l1_seq_reg;
            ctx_next[`STL_CTX_POOL]      = l1_pool_reg;
            ctx_next[`STL_CTX_EPOCH]     = desc[`STL_DESC_EPOCH];
            ctx_next[`STL_CTX_PVALID]    = l1_pool_valid;
            ctx_next[`STL_CTX_BASE]      = desc[`STL_DESC_BASE];
            ctx_next[`STL_CTX_SIZE_LOG]  = desc[`STL_DESC_SIZE_LOG];
            ctx_next[`STL_CTX_POLICY]    = desc[`STL_DESC_POLICY];
            ctx_next[`STL_CTX_DSEL]      = desc[`STL_DESC_DSEL];
            ctx_next[`STL_CTX_WEIGHTED]  = desc[`STL_DESC_WEIGHTED];
            ctx_next[`STL_CTX_UPCNT]     = desc[`STL_DESC_UPCNT];
            ctx_next[`STL_CTX_LENS]      = desc[`STL_DESC_LENS];
            ctx_next[`STL_CTX_FP]        = fp;
            ctx_next[`STL_CTX_BKT_A]     = bucket_a_index;
            ctx_next[`STL_CTX_BKT_B]     = bucket_b_index;
            ctx_next[`STL_CTX_GAP]       = l1_gap;
            ctx_next[`STL_CTX_KEY_DEPTH] = desc[`STL_DESC_KEY_DEPTH];
            ctx_next[`STL_CTX_KEY_ECN]   = desc[`STL_DESC_KEY_ECN];
            ctx_next[`STL_CTX_GAIN]      = desc[`STL_DESC_GAIN];
        end
    end

    reg                  l2_valid_reg;
    reg [`STL_CTX_W-1:0] l2_ctx_reg;

    always @(posedge clk) begin
        if (rst) begin
            l2_valid_reg <= 1'b0;
        end else begin
            l2_valid_reg <= l1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (l1_valid_reg) begin
            l2_ctx_reg <= ctx_next;
        end
    end

    assign out_valid = l2_valid_reg;
    assign out_ctx   = l2_ctx_reg;

    // ------------------------------------------------------------------------
    // Way RAM read enables
    // ------------------------------------------------------------------------
    // Each way of the flow table reads under its own copy of l2_valid_reg,
    // which loads the macro enables and row selects of that way alone. The
    // copies are kept so that synthesis does not merge them back.
    genvar way;
    generate
        if (HAS_FTAB != 0) begin : g_ram_valid
            for (way = 0; way < `STL_LOC_WAYS; way = way + 1) begin : g_way
                (* keep *) reg copy_reg;

                always @(posedge clk) begin
                    if (rst) begin
                        copy_reg <= 1'b0;
                    end else begin
                        copy_reg <= l1_valid_reg;
                    end
                end

                assign out_ram_valid[way] = copy_reg;
            end
        end else begin : g_no_ram_valid
            assign out_ram_valid = {`STL_LOC_WAYS{1'b0}};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Unused inputs
    // ------------------------------------------------------------------------
    wire unused_inputs = &{1'b0,
                           cfg_copy,
                           cfg_addr,
                           cfg_data,
                           flags,
                           s_lookup_tdata[`STL_LK_W-1:`STL_KEY_W],
                           desc[`STL_DESC_ALPHA],
                           desc[`STL_DESC_HYST],
                           desc[`STL_DESC_STALE],
                           desc[`STL_DESC_ECN_ALPHA],
                           desc[`STL_DESC_ECN_HYST],
                           bucket_a,
                           bucket_b,
                           scan_req_index};

endmodule
