// ============================================================================
// stl_ttree.v : level-banked winner tree with pool roots
// ============================================================================
`include "stl_defs.vh"

module stl_ttree #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  wire                    clk,
    input  wire                    rst,
    output wire                    ttree_init_done,

    input  wire                    upd_valid,
    input  wire [SLOT_W-1:0]       upd_slot,
    input  wire [POOL_W-1:0]       upd_pool,
    input  wire                    upd_root_en,
    input  wire [`STL_LEVEL_W-1:0] upd_level,
    input  wire [`STL_TVAL_W-1:0]  upd_value,

    input  wire [POOL_W-1:0]       root_pool,
    output wire [`STL_NODE_W-1:0]  root_value
);

    localparam N_POOLS  = (1 << POOL_W);
    localparam NODE_W   = `STL_NODE_W;
    localparam TVAL_W   = `STL_TVAL_W;
    localparam SLOT_F   = `STL_SLOT_MAX_W;
    localparam LEVEL_W  = `STL_LEVEL_W;
    localparam STAGES   = 2 * SLOT_W + 2;
    localparam LAST     = STAGES - 1;
    localparam WORK     = STAGES - 2;

    // Value of a node nobody has written: class OUT, key all ones
    localparam [TVAL_W-1:0] IDLE_VALUE = {`STL_CLASS_OUT, {`STL_LOAD_W{1'b1}}};

    wire update_accept;

    assign update_accept = upd_valid;

    // ------------------------------------------------------------------------
    // Initialization sweep
    // ------------------------------------------------------------------------
    reg [SLOT_W-1:0] sweep_index_reg;
    reg              init_done_reg;

    always @(posedge clk) begin
        if (rst) begin
            sweep_index_reg <= {SLOT_W{1'b0}};
            init_done_reg   <= 1'b0;
        end else if (!init_done_reg) begin
            sweep_index_reg <= sweep_index_reg + 1'b1;
            if (&sweep_index_reg) begin
                init_done_reg <= 1'b1;
            end
        end
    end

    assign ttree_init_done = init_done_reg;

    // Each level has its own registered sweep write, so the end of the
    // sweep does not fan out from one register to the write ports of all
    // levels. Bit l is high while the sweep writes level l.
    reg  [SLOT_W-1:0] sweep_write_reg;
    wire [SLOT_W-1:0] sweep_index_next = sweep_index_reg + 1'b1;
    integer           sweep_level;

    always @(posedge clk) begin
        for (sweep_level = 0; sweep_level < SLOT_W; sweep_level = sweep_level + 1) begin
            if (rst) begin
                sweep_write_reg[sweep_level] <= 1'b1;
            end else if (!init_done_reg) begin
                sweep_write_reg[sweep_level] <= !(&sweep_index_reg) &&
                    ((sweep_index_next >> (SLOT_W - sweep_level)) == {SLOT_W{1'b0}});
            end
        end
    end

    // ------------------------------------------------------------------------
    // Update pipeline
    // ------------------------------------------------------------------------
    // Stage j of an update at level k does tree work while j <= 2k+1. The
    // update then rides on to the last stage, so every pool root is written
    // from one place and in arrival order. The path needs no slot register
    // because the upper slot bits of a node's winner are the node's index.
    reg  [STAGES-1:0]         stage_valid;
    reg  [STAGES*POOL_W-1:0]  stage_pool;
    reg  [STAGES-1:0]         stage_root_en;
    reg  [STAGES*NODE_W-1:0]  stage_node;
    reg  [WORK*LEVEL_W-1:0]   stage_level;
    reg  [LAST-1:0]           stage_active;
    wire [LAST*NODE_W-1:0]    stage_node_next;

    // Sibling per level
    reg  [SLOT_W-1:0]         sibling_forward;
    reg  [SLOT_W*NODE_W-1:0]  sibling_forward_node;
    reg  [SLOT_W*NODE_W-1:0]  sibling;

    // Input stage
    always @(posedge clk) begin
        if (rst) begin
            stage_valid[0]  <= 1'b0;
            stage_active[0] <= 1'b0;
        end else begin
            stage_valid[0]  <= update_accept && init_done_reg;
            stage_active[0] <= update_accept && init_done_reg;
        end
    end

    always @(posedge clk) begin
        if (upd_valid) begin
            stage_pool[0 +: POOL_W]   <= upd_pool;
            stage_root_en[0]          <= upd_root_en;
            stage_level[0 +: LEVEL_W] <= upd_level;
            stage_node[0 +: NODE_W]   <= {upd_value, {(SLOT_F-SLOT_W){1'b0}}, upd_slot};
        end
    end

    genvar j;
    generate
        for (j = 1; j < STAGES; j = j + 1) begin : g_shift
            always @(posedge clk) begin
                if (rst) begin
                    stage_valid[j] <= 1'b0;
                end else begin
                    stage_valid[j] <= stage_valid[j-1];
                end
            end

            always @(posedge clk) begin
                if (stage_valid[j-1]) begin
                    stage_pool[j*POOL_W +: POOL_W] <= stage_pool[(j-1)*POOL_W +: POOL_W];
                    stage_root_en[j]               <= stage_root_en[j-1];
                    stage_node[j*NODE_W +: NODE_W] <= stage_node_next[(j-1)*NODE_W +: NODE_W];
                end
            end

            if (j < LAST) begin : g_path
                wire [LEVEL_W:0] level = {1'b0, stage_level[(j-1)*LEVEL_W +: LEVEL_W]};

                always @(posedge clk) begin
                    if (rst) begin
                        stage_active[j] <= 1'b0;
                    end else begin
                        stage_active[j] <= stage_active[j-1] && (2 * level + 1 >= j);
                    end
                end

                if (j < WORK) begin : g_depth
                    always @(posedge clk) begin
                        if (stage_active[j-1]) begin
                            stage_level[j*LEVEL_W +: LEVEL_W] <= stage_level[(j-1)*LEVEL_W +: LEVEL_W];
                        end
                    end
                end
            end
        end

        for (j = 0; j < LAST; j = j + 1) begin : g_stage
            // Compare stages 2l+2 replace the node by its parent
            if (j >= 2 && j % 2 == 0) begin : g_compare
                wire [NODE_W-1:0] node         = stage_node[j*NODE_W +: NODE_W];
                wire [NODE_W-1:0] sibling_node = sibling[(j/2-1)*NODE_W +: NODE_W];

                assign stage_node_next[j*NODE_W +: NODE_W] =
                    (stage_active[j] && sibling_node < node) ? sibling_node : node;
            end else begin : g_carry
                assign stage_node_next[j*NODE_W +: NODE_W] = stage_node[j*NODE_W +: NODE_W];
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Levels
    // ------------------------------------------------------------------------
    // Level l reads its sibling in stage 2l, registers it in stage 2l+1 and
    // compares in stage 2l+2. The path node of level l is written in stage
    // 2l+1, so the one update ahead can write the node being read in the same
    // clock. That write is forwarded rather than left to the RAM, whose read
    // may return the old word.
    genvar l;
    generate
        for (l = 0; l < SLOT_W; l = l + 1) begin : g_level
            localparam ADDR_W  = SLOT_W - l;
            localparam WIDTH   = TVAL_W + l;
            localparam READ_STAGE  = 2 * l;
            localparam WRITE_STAGE = 2 * l + 1;

            wire [ADDR_W-1:0] read_path  = stage_node[READ_STAGE*NODE_W + l +: ADDR_W];
            wire [NODE_W-1:0] write_node = stage_node[WRITE_STAGE*NODE_W +: NODE_W];
            wire [ADDR_W-1:0] update_addr   = write_node[l +: ADDR_W];
            wire [ADDR_W-1:0] rd_addr    = read_path ^ {{(ADDR_W-1){1'b0}}, 1'b1};
            wire [ADDR_W-1:0] sibling_addr   = update_addr ^ {{(ADDR_W-1){1'b0}}, 1'b1};
            wire              rd_en      = stage_active[READ_STAGE] &&
                                           (stage_level[READ_STAGE*LEVEL_W +: LEVEL_W] > l);
            wire              update_write     = stage_active[WRITE_STAGE];
            wire              sweep_wr;
            wire [ADDR_W-1:0] sweep_addr = sweep_index_reg[ADDR_W-1:0];

            wire              wr_en      = sweep_wr || update_write;
            wire [ADDR_W-1:0] wr_addr    = sweep_wr ? sweep_addr : update_addr;
            wire [WIDTH-1:0]  wr_data;
            wire [WIDTH-1:0]  rd_data;
            wire [NODE_W-1:0] read_node;

            // Sweep writes the lowest leaf of each subtree
            assign sweep_wr = sweep_write_reg[l];

            if (l == 0) begin : g_leaf
                assign wr_data = sweep_wr ? IDLE_VALUE : write_node[NODE_W-1:SLOT_F];
                assign read_node = {rd_data, {(SLOT_F-SLOT_W){1'b0}}, sibling_addr};
            end else begin : g_inner
                assign wr_data = sweep_wr ? {IDLE_VALUE, {l{1'b0}}}
                                          : {write_node[NODE_W-1:SLOT_F], write_node[l-1:0]};
                assign read_node = {rd_data[WIDTH-1:l], {(SLOT_F-SLOT_W){1'b0}},
                                  sibling_addr, rd_data[l-1:0]};
            end

            stl_ram_1r1w #(
                .WIDTH  (WIDTH),
                .ADDR_W (ADDR_W)
            ) u_level (
                .clk     (clk),
                .wr_en   (wr_en),
                .wr_addr (wr_addr),
                .wr_data (wr_data),
                .rd_en   (rd_en),
                .rd_addr (rd_addr),
                .rd_data (rd_data)
            );

            // Forward from the update one stage ahead
            always @(posedge clk) begin
                if (rd_en) begin
                    sibling_forward[l]                       <= update_write && (update_addr == rd_addr);
                    sibling_forward_node[l*NODE_W +: NODE_W] <= write_node;
                end
            end

            always @(posedge clk) begin
                if (stage_active[WRITE_STAGE] && stage_level[WRITE_STAGE*LEVEL_W +: LEVEL_W] > l) begin
                    sibling[l*NODE_W +: NODE_W] <= sibling_forward[l] ? sibling_forward_node[l*NODE_W +: NODE_W]
                                                                  : read_node;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Pool roots
    // ------------------------------------------------------------------------
    // Roots are registers, not a RAM, because stl_p2c registers root_value
    // in the clock that it drives root_pool.
    wire                      root_wr_en   = stage_valid[LAST] && stage_root_en[LAST];
    wire [POOL_W-1:0]         root_wr_pool = stage_pool[LAST*POOL_W +: POOL_W];
    wire [NODE_W-1:0]         root_wr_node = stage_node[LAST*NODE_W +: NODE_W];
    wire [N_POOLS*NODE_W-1:0] root_all;

    genvar p;
    generate
        for (p = 0; p < N_POOLS; p = p + 1) begin : g_root
            localparam [POOL_W-1:0] POOL = p;

            reg [NODE_W-1:0] root_reg;

            always @(posedge clk) begin
                if (rst) begin
                    root_reg <= {IDLE_VALUE, {SLOT_F{1'b0}}};
                end else if (root_wr_en && root_wr_pool == POOL) begin
                    root_reg <= root_wr_node;
                end
            end

            assign root_all[p*NODE_W +: NODE_W] = root_reg;
        end
    endgenerate

    assign root_value = root_all[root_pool*NODE_W +: NODE_W];

endmodule
