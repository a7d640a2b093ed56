// ============================================================================
// stl_csr_engine.v : command engine and configuration bus
// ============================================================================
`include "stl_defs.vh"

module stl_csr_engine #(
    parameter HAS_TREE   = 1,
    parameter HAS_WEIGHT = 1,
    parameter HAS_FTAB   = 1,
    parameter SLOT_W     = 12,
    parameter POOL_W     = 8
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        init_done,
    output wire                        csr_init_done,

    // Command queue head
    input  wire                        cmd_valid,
    input  wire [63:0]                 cmd_data,
    output wire                        cmd_pop,

    // Completion
    output wire                        busy,
    output wire                        done_valid,
    output wire                        err_valid,
    output wire [7:0]                  err_code,
    output wire [63:0]                 err_command,

    // Configuration bus
    output reg                         cfg_valid,
    output reg  [`STL_CFG_KIND_W-1:0]  cfg_kind,
    output reg                         cfg_copy,
    output reg  [`STL_CFG_ADDR_W-1:0]  cfg_addr,
    output reg  [`STL_CFG_DATA_W-1:0]  cfg_data,

    // Scanner and snapshot
    input  wire [31:0]                 scan_passes,
    output reg                         snap_req,
    input  wire                        snap_done
);

    localparam SRC_ROW_W    = 9;
    localparam SRC_COL_W    = 12 - SRC_ROW_W;
    localparam SRC_ENTRY_W  = `STL_CFGR_ENTRY_W;
    localparam SRC_W        = 4 * SRC_ENTRY_W;
    localparam SRC_ROW_BITS = (1 << SRC_COL_W) * SRC_W;
    // Clocks from the descriptor write until no lookup of the old epoch is left
    localparam [5:0] FOLD_WAIT = 6'd32;
    // MEMBER_ADD ends 10 clocks after its slot word is on the bus, so that
    // the connection unit has the slot's shadow full bit in force before
    // DONE_COUNT counts the command
    localparam [5:0] ADD_WAIT  = 6'd9;

    // Slot record
    localparam SR_ADMIN  = 0;
    localparam SR_WEIGHT = 2;
    localparam SR_POOL   = 10;
    localparam SR_SRC    = SR_POOL + POOL_W;
    localparam SR_SRCV   = SR_SRC + 12;
    localparam SR_STV    = SR_SRCV + 1;
    localparam SR_STP    = SR_STV + 1;
    localparam SR_STAMP  = SR_STP + 1;
    localparam SR_LIVE   = SR_STAMP + 32;
    localparam SR_LIMIT  = SR_LIVE + 1;
    localparam SR_RAMP   = SR_LIMIT + 16;
    localparam SR_W      = SR_RAMP + 3;

    // Pool state record
    localparam PS_VALID  = 0;
    localparam PS_EPOCH  = 1;
    localparam PS_BASE   = 9;
    localparam PS_SIZE   = PS_BASE + SLOT_W;
    localparam PS_STAMP  = PS_SIZE + 4;
    localparam PS_W      = PS_STAMP + 32;

    // Pool parameters, kept as command bits 59:24
    localparam PP_W      = 36;

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam [4:0] S_SWEEP      = 5'd0,
                     S_IDLE       = 5'd1,
                     S_FETCH      = 5'd2,
                     S_READ1      = 5'd3,
                     S_READ2      = 5'd4,
                     S_CHECK      = 5'd5,
                     S_DECIDE     = 5'd6,
                     S_POOL_SET   = 5'd7,
                     S_ADD_SLOT   = 5'd8,
                     S_ADD_TSLOT  = 5'd9,
                     S_ADD_SRC    = 5'd10,
                     S_MEMBER     = 5'd11,
                     S_UNMAP_SRC  = 5'd12,
                     S_SNAP       = 5'd13,
                     S_SNAP_WAIT  = 5'd14,
                     S_CM_SETUP   = 5'd15,
                     S_CM_REBUILD = 5'd16,
                     S_CM_DESC    = 5'd17,
                     S_CM_DIRTY   = 5'd18,
                     S_CM_FOLD    = 5'd19,
                     S_CM_END     = 5'd20,
                     S_DONE       = 5'd21,
                     S_CM_UNMAP   = 5'd22,
                     S_ADD_WAIT   = 5'd23;

    reg [4:0] state_reg;
    reg [4:0] state_next;

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    // Epochs count modulo 256 through zero, so the copy parity always flips
    function [7:0] epoch_after;
        input [7:0] epoch;
        begin
            epoch_after = epoch + 8'd1;
        end
    endfunction

    function [`STL_CFG_ADDR_W-1:0] slot_addr;
        input [SLOT_W-1:0] slot;
        begin
            slot_addr = {`STL_CFG_ADDR_W{1'b0}};
            slot_addr[SLOT_W-1:0] = slot;
        end
    endfunction

    function [SRC_ENTRY_W-1:0] source_entry;
        input [SLOT_W-1:0] slot;
        begin
            source_entry = {SRC_ENTRY_W{1'b0}};
            source_entry[SRC_ENTRY_W-1] = 1'b1;
            source_entry[SLOT_W-1:0]    = slot;
        end
    endfunction

    function [`STL_CFG_DATA_W-1:0] slot_word;
        input [1:0]        admin;
        input [7:0]        weight;
        input [POOL_W-1:0] pool;
        input              reset;
        input              inpool;
        input [15:0]       limit;
        input [2:0]        ramp;
        input              clear;
        begin
            slot_word = {`STL_CFG_DATA_W{1'b0}};
            slot_word[`STL_CFGS_ADMIN]  = admin;
            slot_word[`STL_CFGS_WEIGHT] = weight;
            slot_word[`STL_CFGS_POOL]   = 8'd0;
            slot_word[10 +: POOL_W]     = pool;
            slot_word[`STL_CFGS_RESET]  = reset;
            slot_word[`STL_CFGS_INPOOL] = inpool;
            slot_word[`STL_CFGS_LIMIT]  = limit;
            slot_word[`STL_CFGS_RAMP]   = ramp;
            slot_word[`STL_CFGS_CLEAR]  = clear;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Command fields
    // ------------------------------------------------------------------------
    reg  [63:0]       cmd_reg;
    reg  [7:0]        err_reg;

    wire [3:0]        op          = cmd_reg[`STL_CMD_OP];
    wire              op_pool_set = (op == `STL_OP_POOL_SET);
    wire              op_add      = (op == `STL_OP_MEMBER_ADD);
    wire              op_drain    = (op == `STL_OP_MEMBER_DRAIN);
    wire              op_down     = (op == `STL_OP_MEMBER_DOWN);
    wire              op_commit   = (op == `STL_OP_EPOCH_COMMIT);
    wire              op_snapshot = (op == `STL_OP_SNAPSHOT);

    wire [7:0]        pool_field  = op_add ? cmd_reg[`STL_MA_POOL] : cmd_reg[`STL_PS_POOL];
    wire [POOL_W-1:0] cmd_pool    = pool_field[POOL_W-1:0];
    wire [SLOT_W-1:0] cmd_slot    = cmd_reg[SLOT_W-1:0];
    wire [PP_W-1:0]   ps_params   = cmd_reg[59:24];

    wire [7:0]        ma_weight   = cmd_reg[`STL_MA_WEIGHT];
    wire [11:0]       ma_src      = cmd_reg[`STL_MA_SRC];
    wire              ma_src_valid = cmd_reg[`STL_MA_SRC_VALID];
    wire [15:0]       ma_limit    = cmd_reg[`STL_MA_LIMIT];
    wire [2:0]        ma_ramp     = cmd_reg[`STL_MA_RAMP];

    // ------------------------------------------------------------------------
    // Range field copies
    // ------------------------------------------------------------------------
    // The pool, base and size fields reach the range registers and overlap
    // compares of all 256 pools. They are loaded with cmd_reg into one copy
    // per group of pools, kept so that synthesis does not merge the copies.
    wire [3:0]        pop_op         = cmd_data[`STL_CMD_OP];
    wire [7:0]        pop_pool_field = (pop_op == `STL_OP_MEMBER_ADD) ? cmd_data[`STL_MA_POOL] :
                                                                         cmd_data[`STL_PS_POOL];
    wire [`STL_POOL_COPIES*POOL_W-1:0] pool_copy;
    wire [`STL_POOL_COPIES*SLOT_W-1:0] base_copy;
    wire [`STL_POOL_COPIES*4-1:0]      size_copy;

    genvar c;
    generate
        for (c = 0; c < `STL_POOL_COPIES; c = c + 1) begin : g_field_copy
            (* keep *) reg [POOL_W-1:0] pool_reg;
            (* keep *) reg [SLOT_W-1:0] base_reg;
            (* keep *) reg [3:0]        size_reg;

            always @(posedge clk) begin
                if (cmd_pop) begin
                    pool_reg <= pop_pool_field[POOL_W-1:0];
                    base_reg <= cmd_data[8 +: SLOT_W];
                    size_reg <= cmd_data[`STL_PS_SIZE_LOG];
                end
            end

            assign pool_copy[c*POOL_W +: POOL_W] = pool_reg;
            assign base_copy[c*SLOT_W +: SLOT_W] = base_reg;
            assign size_copy[c*4 +: 4]           = size_reg;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Shadow stores
    // ------------------------------------------------------------------------
    reg                     slot_rd_en;
    reg  [SLOT_W-1:0]       slot_rd_addr;
    wire [SR_W-1:0]         slot_rd_data;
    reg                     slot_wr_en;
    reg  [SLOT_W-1:0]       slot_wr_addr;
    reg  [SR_W-1:0]         slot_wr_data;

    reg                     state_rd_en;
    reg  [POOL_W-1:0]       state_rd_addr;
    wire [PS_W-1:0]         state_rd_data;
    reg                     state_wr_en;
    reg  [PS_W-1:0]         state_wr_data;

    reg                     param_wr_en;
    wire [PP_W-1:0]         param_rd_data;

    reg                     src_rd_en;
    reg  [SRC_ROW_W-1:0]    src_rd_addr;
    wire [SRC_ROW_BITS-1:0] src_rd_data;
    reg                     src_wr_en;
    reg  [SRC_ROW_W-1:0]    src_wr_addr;
    reg  [SRC_ROW_BITS-1:0] src_wr_data;

    wire                    sweep_last;

    stl_csr_store #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_store (
        .clk           (clk),
        .rst           (rst),
        .sweep_en      (state_reg == S_SWEEP),
        .sweep_last    (sweep_last),
        .csr_init_done (csr_init_done),
        .slot_rd_en    (slot_rd_en),
        .slot_rd_addr  (slot_rd_addr),
        .slot_rd_data  (slot_rd_data),
        .slot_wr_en    (slot_wr_en),
        .slot_wr_addr  (slot_wr_addr),
        .slot_wr_data  (slot_wr_data),
        .state_rd_en   (state_rd_en),
        .state_rd_addr (state_rd_addr),
        .state_rd_data (state_rd_data),
        .param_rd_data (param_rd_data),
        .state_wr_en   (state_wr_en),
        .state_wr_addr (cmd_pool),
        .state_wr_data (state_wr_data),
        .param_wr_en   (param_wr_en),
        .param_wr_addr (cmd_pool),
        .param_wr_data (ps_params),
        .src_rd_en     (src_rd_en),
        .src_rd_addr   (src_rd_addr),
        .src_rd_data   (src_rd_data),
        .src_wr_en     (src_wr_en),
        .src_wr_addr   (src_wr_addr),
        .src_wr_data   (src_wr_data)
    );

    // ------------------------------------------------------------------------
    // Shadow ranges
    // ------------------------------------------------------------------------
    wire              range_set;
    wire [SLOT_W-1:0] range_base;
    wire [3:0]        range_size;
    wire              range_overlap;

    stl_csr_pools #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_pools (
        .clk               (clk),
        .rst               (rst),
        .pool_copy         (pool_copy),
        .base_copy         (base_copy),
        .size_copy         (size_copy),
        .set_en            (state_reg == S_POOL_SET),
        .commit_en         (state_reg == S_CM_END),
        .query_set         (range_set),
        .query_shadow_base (range_base),
        .query_shadow_size (range_size),
        .query_overlap     (range_overlap)
    );

    // ------------------------------------------------------------------------
    // Command records
    // ------------------------------------------------------------------------
    reg [SR_W-1:0]         slot_rec_reg;
    reg [PS_W-1:0]         pool_rec_reg;
    reg                    owner_parity_reg;
    reg [31:0]             owner_stamp_reg;
    reg [PP_W-1:0]         param_reg;
    reg [SRC_ROW_BITS-1:0] src_row_reg;
    reg [SRC_ROW_BITS-1:0] unmap_row_reg;
    reg [SLOT_W-1:0]       unmap_slot_reg;

    wire [1:0]        rec_admin  = slot_rec_reg[SR_ADMIN +: 2];
    wire [7:0]        rec_weight = slot_rec_reg[SR_WEIGHT +: 8];
    wire [POOL_W-1:0] rec_pool   = slot_rec_reg[SR_POOL +: POOL_W];
    wire [11:0]       rec_src    = slot_rec_reg[SR_SRC +: 12];
    wire              rec_srcv   = slot_rec_reg[SR_SRCV];
    wire              rec_stv    = slot_rec_reg[SR_STV];
    wire              rec_stp    = slot_rec_reg[SR_STP];
    wire [31:0]       rec_stamp  = slot_rec_reg[SR_STAMP +: 32];
    wire              rec_live   = slot_rec_reg[SR_LIVE];
    wire [15:0]       rec_limit  = slot_rec_reg[SR_LIMIT +: 16];
    wire [2:0]        rec_ramp   = slot_rec_reg[SR_RAMP +: 3];

    // ------------------------------------------------------------------------
    // Source mapping
    // ------------------------------------------------------------------------
    // MEMBER_ADD takes the first free entry of its source. MEMBER_DOWN and a
    // commit that makes a mapped slot absent clear the slot's entry.
    wire [SLOT_W-1:0]    unmap_slot  = op_commit ? unmap_slot_reg : cmd_slot;
    wire [SRC_COL_W-1:0] src_col     = ma_src[SRC_COL_W-1:0];
    wire [SRC_ROW_W-1:0] src_row     = ma_src[11:SRC_COL_W];
    wire [SRC_W-1:0]     src_entry   = src_row_reg[src_col * SRC_W +: SRC_W];
    wire [SRC_COL_W-1:0] unmap_col   = rec_src[SRC_COL_W-1:0];
    wire [SRC_ROW_W-1:0] unmap_row   = rec_src[11:SRC_COL_W];
    wire [SRC_W-1:0]     unmap_entry = unmap_row_reg[unmap_col * SRC_W +: SRC_W];

    reg  [SRC_W-1:0]        src_entry_added;
    reg  [SRC_W-1:0]        src_entry_removed;
    reg                     src_free;
    reg  [SRC_ROW_BITS-1:0] unmap_row_next;
    integer e;

    always @(*) begin
        src_entry_added   = src_entry;
        src_entry_removed = unmap_entry;
        src_free          = 1'b0;
        for (e = 0; e < 4; e = e + 1) begin
            if (!src_entry[e * SRC_ENTRY_W + SRC_ENTRY_W - 1] && !src_free) begin
                src_entry_added[e * SRC_ENTRY_W +: SRC_ENTRY_W] = source_entry(cmd_slot);
                src_free = 1'b1;
            end
            if (unmap_entry[e * SRC_ENTRY_W +: SRC_ENTRY_W] == source_entry(unmap_slot)) begin
                src_entry_removed[e * SRC_ENTRY_W + SRC_ENTRY_W - 1] = 1'b0;
            end
        end
        unmap_row_next = unmap_row_reg;
        unmap_row_next[unmap_col * SRC_W +: SRC_W] = src_entry_removed;
    end

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    wire [7:0] check_code;

    stl_csr_check #(
        .HAS_TREE   (HAS_TREE),
        .HAS_WEIGHT (HAS_WEIGHT),
        .HAS_FTAB   (HAS_FTAB),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W)
    ) u_check (
        .clk           (clk),
        .check_en      (state_reg == S_CHECK),
        .command       (cmd_reg),
        .slot_admin    (rec_admin),
        .slot_live     (rec_live),
        .stamp_valid   (rec_stv),
        .stamp_pending (rec_stp),
        .slot_stamp    (rec_stamp),
        .pool_stamp    (owner_stamp_reg),
        .scan_passes   (scan_passes),
        .source_free   (src_free),
        .range_set     (range_set),
        .range_base    (range_base),
        .range_size    (range_size),
        .range_overlap (range_overlap),
        .code          (check_code)
    );

    // Member edits go to the copy of the pool's next epoch
    wire [7:0] add_epoch    = epoch_after(pool_rec_reg[PS_EPOCH +: 8]);
    wire       member_copy  = !owner_parity_reg;

    // A slot added again after it has retired starts its flow count afresh
    wire       add_clear    = (HAS_FTAB != 0) && (rec_admin == `STL_ADMIN_DOWN);

    // ------------------------------------------------------------------------
    // Commit walk
    // ------------------------------------------------------------------------
    reg  [5:0]                 wait_reg;
    wire                       walk_idle;
    wire                       walk_rd_en;
    wire [SLOT_W-1:0]          walk_rd_addr;
    wire                       walk_wr_en;
    wire [SLOT_W-1:0]          walk_wr_addr;
    wire [SR_W-1:0]            walk_wr_data;
    wire [PS_W-1:0]            walk_pool_record;
    wire                       walk_unmap_req;
    wire [SLOT_W-1:0]          walk_unmap_slot;
    wire [SR_W-1:0]            walk_unmap_record;
    wire                       walk_bus_valid;
    wire [`STL_CFG_KIND_W-1:0] walk_bus_kind;
    wire                       walk_bus_copy;
    wire [`STL_CFG_ADDR_W-1:0] walk_bus_addr;
    wire [`STL_CFG_DATA_W-1:0] walk_bus_data;

    stl_csr_walk #(
        .HAS_TREE (HAS_TREE),
        .HAS_FTAB (HAS_FTAB),
        .SLOT_W   (SLOT_W),
        .POOL_W   (POOL_W)
    ) u_walk (
        .clk          (clk),
        .rst          (rst),
        .setup_en     (state_reg == S_CM_SETUP),
        .rebuild_en   (state_reg == S_CM_REBUILD),
        .desc_en      (state_reg == S_CM_DESC),
        .dirty_en     (state_reg == S_CM_DIRTY),
        .fold_en      (state_reg == S_CM_FOLD),
        .wait_over    (wait_reg == 6'd0),
        .walk_hold    ((state_reg == S_CM_UNMAP) || (state_reg == S_UNMAP_SRC)),
        .walk_idle    (walk_idle),
        .setup_pool   (cmd_pool),
        .setup_base   (range_base),
        .setup_size   (range_size),
        .old_valid    (pool_rec_reg[PS_VALID]),
        .old_base     (pool_rec_reg[PS_BASE +: SLOT_W]),
        .old_size     (pool_rec_reg[PS_SIZE +: 4]),
        .setup_epoch  (add_epoch),
        .old_stamp    (pool_rec_reg[PS_STAMP +: 32]),
        .params       (param_reg),
        .scan_passes  (scan_passes),
        .slot_rd_en   (walk_rd_en),
        .slot_rd_addr (walk_rd_addr),
        .slot_rd_data (slot_rd_data),
        .slot_wr_en   (walk_wr_en),
        .slot_wr_addr (walk_wr_addr),
        .slot_wr_data (walk_wr_data),
        .pool_record  (walk_pool_record),
        .unmap_req    (walk_unmap_req),
        .unmap_slot   (walk_unmap_slot),
        .unmap_record (walk_unmap_record),
        .bus_valid    (walk_bus_valid),
        .bus_kind     (walk_bus_kind),
        .bus_copy     (walk_bus_copy),
        .bus_addr     (walk_bus_addr),
        .bus_data     (walk_bus_data)
    );

    always @(posedge clk) begin
        if (rst) begin
            wait_reg <= 6'd0;
        end else if (state_reg == S_CM_DESC) begin
            wait_reg <= FOLD_WAIT;
        end else if (state_reg == S_ADD_SLOT) begin
            wait_reg <= ADD_WAIT;
        end else if (wait_reg != 6'd0) begin
            wait_reg <= wait_reg - 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Sequencing
    // ------------------------------------------------------------------------
    assign cmd_pop     = (state_reg == S_IDLE) && init_done && cmd_valid;
    assign busy        = (state_reg != S_IDLE) && (state_reg != S_SWEEP);
    assign done_valid  = (state_reg == S_DONE);
    assign err_valid   = (state_reg == S_DONE) && (err_reg != `STL_ERR_NONE);
    assign err_code    = err_reg;
    assign err_command = cmd_reg;

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            S_SWEEP:      if (sweep_last) state_next = S_IDLE;
            S_IDLE:       if (cmd_pop) state_next = S_FETCH;
            S_FETCH:      state_next = S_READ1;
            S_READ1:      state_next = S_READ2;
            S_READ2:      state_next = S_CHECK;
            S_CHECK:      state_next = S_DECIDE;
            S_DECIDE: begin
                if (check_code != `STL_ERR_NONE) begin
                    state_next = S_DONE;
                end else if (op_pool_set) begin
                    state_next = S_POOL_SET;
                end else if (op_add) begin
                    state_next = S_ADD_SLOT;
                end else if (op_drain || op_down) begin
                    state_next = S_MEMBER;
                end else if (op_commit) begin
                    state_next = S_CM_SETUP;
                end else if (op_snapshot) begin
                    state_next = S_SNAP;
                end else begin
                    state_next = S_DONE;
                end
            end
            S_POOL_SET:   state_next = S_DONE;
            S_ADD_SLOT:   state_next = S_ADD_TSLOT;
            S_ADD_TSLOT:  state_next = ma_src_valid ? S_ADD_SRC : S_ADD_WAIT;
            S_ADD_SRC:    state_next = S_ADD_WAIT;
            S_ADD_WAIT:   if (wait_reg == 6'd0) state_next = S_DONE;
            S_MEMBER:     state_next = (op_down && rec_srcv) ? S_UNMAP_SRC : S_DONE;
            S_UNMAP_SRC:  state_next = op_commit ? S_CM_REBUILD : S_DONE;
            S_SNAP:       state_next = S_SNAP_WAIT;
            S_SNAP_WAIT:  if (snap_done) state_next = S_DONE;
            S_CM_SETUP:   state_next = S_CM_REBUILD;
            S_CM_REBUILD: begin
                if (walk_unmap_req) begin
                    state_next = S_CM_UNMAP;
                end else if (walk_idle) begin
                    state_next = S_CM_DESC;
                end
            end
            S_CM_UNMAP:   state_next = S_UNMAP_SRC;
            S_CM_DESC:    state_next = S_CM_DIRTY;
            S_CM_DIRTY:   if (walk_idle && (wait_reg == 6'd0)) state_next = S_CM_FOLD;
            S_CM_FOLD:    if (walk_idle) state_next = S_CM_END;
            S_CM_END:     state_next = S_DONE;
            S_DONE:       state_next = S_IDLE;
            default:      state_next = S_IDLE;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            state_reg <= S_SWEEP;
            err_reg   <= `STL_ERR_NONE;
            snap_req  <= 1'b0;
        end else begin
            state_reg <= state_next;
            snap_req  <= (state_next == S_SNAP);
            if (state_reg == S_DECIDE) begin
                err_reg <= check_code;
            end else if (state_reg == S_IDLE) begin
                err_reg <= `STL_ERR_NONE;
            end
        end
    end

    always @(posedge clk) begin
        if (cmd_pop) begin
            cmd_reg <= cmd_data;
        end
        if (state_reg == S_READ1) begin
            slot_rec_reg <= slot_rd_data;
            pool_rec_reg <= state_rd_data;
            param_reg    <= param_rd_data;
        end
        if ((state_reg == S_READ1) && op_add) begin
            src_row_reg <= src_rd_data;
        end
        if (state_reg == S_READ2) begin
            owner_parity_reg <= state_rd_data[PS_EPOCH];
            owner_stamp_reg <= state_rd_data[PS_STAMP +: 32];
            unmap_row_reg   <= src_rd_data;
        end

        // Slot of the commit whose mapping is removed
        if (walk_unmap_req) begin
            slot_rec_reg   <= walk_unmap_record;
            unmap_slot_reg <= walk_unmap_slot;
        end
        if (state_reg == S_CM_UNMAP) begin
            unmap_row_reg <= src_rd_data;
        end
    end

    // ------------------------------------------------------------------------
    // Store reads
    // ------------------------------------------------------------------------
    always @(*) begin
        slot_rd_en    = 1'b0;
        slot_rd_addr  = cmd_slot;
        state_rd_en   = 1'b0;
        state_rd_addr = cmd_pool;
        src_rd_en     = 1'b0;
        src_rd_addr   = ma_src[11:SRC_COL_W];
        case (state_reg)
            S_FETCH: begin
                slot_rd_en  = 1'b1;
                state_rd_en = 1'b1;
                src_rd_en   = op_add;
            end
            S_READ1: begin
                state_rd_en   = 1'b1;
                state_rd_addr = slot_rd_data[SR_POOL +: POOL_W];
                src_rd_en     = op_down;
                src_rd_addr   = slot_rd_data[SR_SRC + SRC_COL_W +: SRC_ROW_W];
            end
            S_CM_REBUILD, S_CM_FOLD, S_CM_UNMAP, S_UNMAP_SRC: begin
                slot_rd_en   = walk_rd_en;
                slot_rd_addr = walk_rd_addr;
                src_rd_en    = walk_unmap_req;
                src_rd_addr  = walk_unmap_record[SR_SRC + SRC_COL_W +: SRC_ROW_W];
            end
            default: begin
            end
        endcase
    end

    // ------------------------------------------------------------------------
    // Store writes
    // ------------------------------------------------------------------------
    always @(*) begin
        slot_wr_en    = 1'b0;
        slot_wr_addr  = cmd_slot;
        slot_wr_data  = slot_rec_reg;
        state_wr_en   = 1'b0;
        state_wr_data = walk_pool_record;
        param_wr_en   = 1'b0;
        src_wr_en     = 1'b0;
        src_wr_addr   = src_row;
        src_wr_data   = src_row_reg;

        case (state_reg)
            S_POOL_SET: begin
                param_wr_en = 1'b1;
            end

            S_ADD_SLOT: begin
                slot_wr_en = 1'b1;
                slot_wr_data = {SR_W{1'b0}};
                slot_wr_data[SR_ADMIN +: 2]       = `STL_ADMIN_UP;
                slot_wr_data[SR_WEIGHT +: 8]      = ma_weight;
                slot_wr_data[SR_POOL +: POOL_W]   = cmd_pool;
                slot_wr_data[SR_SRC +: 12]        = ma_src;
                slot_wr_data[SR_SRCV]             = ma_src_valid;
                slot_wr_data[SR_LIMIT +: 16]      = ma_limit;
                slot_wr_data[SR_RAMP +: 3]        = ma_ramp;
            end

            S_ADD_TSLOT: begin
                src_wr_en = ma_src_valid;
                src_wr_data[src_col * SRC_W +: SRC_W] = src_entry_added;
            end

            S_MEMBER: begin
                slot_wr_en = 1'b1;
                slot_wr_data[SR_ADMIN +: 2] = op_down ? `STL_ADMIN_DOWN : `STL_ADMIN_DRAIN;
                if (op_down) begin
                    slot_wr_data[SR_SRCV] = 1'b0;
                    slot_wr_data[SR_STV]  = 1'b0;
                    slot_wr_data[SR_STP]  = 1'b0;
                end
            end

            S_UNMAP_SRC: begin
                src_wr_en   = 1'b1;
                src_wr_addr = unmap_row;
                src_wr_data = unmap_row_next;
            end

            S_CM_REBUILD, S_CM_FOLD: begin
                slot_wr_en   = walk_wr_en;
                slot_wr_addr = walk_wr_addr;
                slot_wr_data = walk_wr_data;
            end

            S_CM_END: begin
                state_wr_en = 1'b1;
            end

            default: begin
            end
        endcase
    end

    // ------------------------------------------------------------------------
    // Configuration bus
    // ------------------------------------------------------------------------
    reg                         bus_valid;
    reg [`STL_CFG_KIND_W-1:0]   bus_kind;
    reg                         bus_copy;
    reg [`STL_CFG_ADDR_W-1:0]   bus_addr;
    reg [`STL_CFG_DATA_W-1:0]   bus_data;

    always @(*) begin
        bus_valid = walk_bus_valid;
        bus_kind  = walk_bus_kind;
        bus_copy  = walk_bus_copy;
        bus_addr  = walk_bus_addr;
        bus_data  = walk_bus_data;

        case (state_reg)
            S_ADD_SLOT: begin
                bus_valid = 1'b1;
                bus_kind  = `STL_CFG_SLOT;
                bus_copy  = add_epoch[0];
                bus_addr  = slot_addr(cmd_slot);
                bus_data  = slot_word(`STL_ADMIN_UP, ma_weight, cmd_pool, 1'b1, 1'b1,
                                      ma_limit, ma_ramp, add_clear);
            end

            S_ADD_TSLOT: begin
                bus_valid = 1'b1;
                bus_kind  = `STL_CFG_TSLOT;
                bus_addr  = slot_addr(cmd_slot);
                bus_data  = {`STL_CFG_DATA_W{1'b0}};
                bus_data[POOL_W-1:0]         = cmd_pool;
                bus_data[`STL_CFGT_ASSIGNED] = 1'b1;
            end

            S_ADD_SRC: begin
                bus_valid = 1'b1;
                bus_kind  = `STL_CFG_SRC;
                bus_addr  = {4'd0, ma_src};
                bus_data  = {`STL_CFG_DATA_W{1'b0}};
                bus_data[SRC_W-1:0] = src_entry_added;
            end

            S_MEMBER: begin
                bus_valid = 1'b1;
                bus_kind  = `STL_CFG_SLOT;
                bus_copy  = member_copy;
                bus_addr  = slot_addr(cmd_slot);
                bus_data  = slot_word(op_down ? `STL_ADMIN_DOWN : `STL_ADMIN_DRAIN,
                                      rec_weight, rec_pool, 1'b0, 1'b1, rec_limit, rec_ramp, 1'b0);
            end

            S_UNMAP_SRC: begin
                bus_valid = 1'b1;
                bus_kind  = `STL_CFG_SRC;
                bus_addr  = {4'd0, rec_src};
                bus_data  = {`STL_CFG_DATA_W{1'b0}};
                bus_data[SRC_W-1:0] = src_entry_removed;
            end

            default: begin
            end
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            cfg_valid <= 1'b0;
        end else begin
            cfg_valid <= bus_valid;
        end
        cfg_kind <= bus_kind;
        cfg_copy <= bus_copy;
        cfg_addr <= bus_addr;
        cfg_data <= bus_data;
    end

endmodule
