// ============================================================================
// stl_csr_engine.v : command sequencer, shadow stores and checks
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
    output wire                        cfg_valid,
    output wire [`STL_CFG_KIND_W-1:0]  cfg_kind,
    output wire                        cfg_copy,
    output wire [`STL_CFG_ADDR_W-1:0]  cfg_addr,
    output wire [`STL_CFG_DATA_W-1:0]  cfg_data,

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

    // Pool parameters, kept as command bits 59:24, and the key settings of
    // POOL_KEY above them in the same row
    localparam PP_W      = `STL_PSET_W;
    localparam PK_W      = `STL_PKEY_W;
    localparam PR_W      = PP_W + PK_W;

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
                     S_ADD_WAIT   = 5'd23,
                     S_POOL_KEY   = 5'd24;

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
    wire              op_pool_key = (op == `STL_OP_POOL_KEY);

    wire [7:0]        pool_field  = op_add ? cmd_reg[`STL_MA_POOL] : cmd_reg[`STL_PS_POOL];
    wire [POOL_W-1:0] cmd_pool    = pool_field[POOL_W-1:0];
    wire [SLOT_W-1:0] cmd_slot    = cmd_reg[SLOT_W-1:0];
    wire [11:0]       ma_src      = cmd_reg[`STL_MA_SRC];
    wire              ma_src_valid = cmd_reg[`STL_MA_SRC_VALID];

    // The engine reads a source row, and the edit step picks its column
    wire              unused_src_col = &{1'b0, ma_src[SRC_COL_W-1:0]};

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
    wire                    slot_wr_en;
    wire [SLOT_W-1:0]       slot_wr_addr;
    wire [SR_W-1:0]         slot_wr_data;

    reg                     state_rd_en;
    reg  [POOL_W-1:0]       state_rd_addr;
    wire [PS_W-1:0]         state_rd_data;
    wire                    state_wr_en;
    wire [PS_W-1:0]         state_wr_data;

    wire [PR_W-1:0]         param_rd_data;
    wire                    param_wr_en;
    wire [PR_W-1:0]         param_wr_data;

    reg                     src_rd_en;
    reg  [SRC_ROW_W-1:0]    src_rd_addr;
    wire [SRC_ROW_BITS-1:0] src_rd_data;
    wire                    src_wr_en;
    wire [SRC_ROW_W-1:0]    src_wr_addr;
    wire [SRC_ROW_BITS-1:0] src_wr_data;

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
        .param_wr_data (param_wr_data),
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
    reg [PR_W-1:0]         param_reg;
    reg [SRC_ROW_BITS-1:0] src_row_reg;
    reg [SRC_ROW_BITS-1:0] unmap_row_reg;
    reg [SLOT_W-1:0]       unmap_slot_reg;

    wire [1:0]        rec_admin  = slot_rec_reg[SR_ADMIN +: 2];
    wire              rec_srcv   = slot_rec_reg[SR_SRCV];
    wire              rec_stv    = slot_rec_reg[SR_STV];
    wire              rec_stp    = slot_rec_reg[SR_STP];
    wire [31:0]       rec_stamp  = slot_rec_reg[SR_STAMP +: 32];
    wire              rec_live   = slot_rec_reg[SR_LIVE];

    wire              src_free;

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

    // Key settings as the descriptor carries them, the depth enable
    // turned back from its stored sense
    wire [PK_W-1:0] key_settings = param_reg[PP_W +: PK_W] ^ {{(PK_W-1){1'b0}}, 1'b1};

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
        .params       (param_reg[PP_W-1:0]),
        .key_settings (key_settings),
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
                end else if (op_pool_key) begin
                    state_next = S_POOL_KEY;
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
            S_POOL_KEY:   state_next = S_DONE;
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
    // Store writes and configuration bus
    // ------------------------------------------------------------------------
    stl_csr_edit #(
        .HAS_FTAB (HAS_FTAB),
        .SLOT_W   (SLOT_W),
        .POOL_W   (POOL_W)
    ) u_edit (
        .clk               (clk),
        .rst               (rst),
        .pool_set_en       (state_reg == S_POOL_SET),
        .pool_key_en       (state_reg == S_POOL_KEY),
        .add_slot_en       (state_reg == S_ADD_SLOT),
        .add_tslot_en      (state_reg == S_ADD_TSLOT),
        .add_src_en        (state_reg == S_ADD_SRC),
        .member_en         (state_reg == S_MEMBER),
        .unmap_src_en      (state_reg == S_UNMAP_SRC),
        .walk_en           ((state_reg == S_CM_REBUILD) || (state_reg == S_CM_FOLD)),
        .commit_end_en     (state_reg == S_CM_END),
        .command           (cmd_reg),
        .pool              (cmd_pool),
        .slot_record       (slot_rec_reg),
        .pool_params       (param_reg),
        .source_row        (src_row_reg),
        .unmap_row         (unmap_row_reg),
        .commit_unmap_slot (unmap_slot_reg),
        .add_copy          (add_epoch[0]),
        .member_copy       (member_copy),
        .source_free       (src_free),
        .walk_wr_en        (walk_wr_en),
        .walk_wr_addr      (walk_wr_addr),
        .walk_wr_data      (walk_wr_data),
        .walk_pool_record  (walk_pool_record),
        .walk_bus_valid    (walk_bus_valid),
        .walk_bus_kind     (walk_bus_kind),
        .walk_bus_copy     (walk_bus_copy),
        .walk_bus_addr     (walk_bus_addr),
        .walk_bus_data     (walk_bus_data),
        .slot_wr_en        (slot_wr_en),
        .slot_wr_addr      (slot_wr_addr),
        .slot_wr_data      (slot_wr_data),
        .state_wr_en       (state_wr_en),
        .state_wr_data     (state_wr_data),
        .param_wr_en       (param_wr_en),
        .param_wr_data     (param_wr_data),
        .src_wr_en         (src_wr_en),
        .src_wr_addr       (src_wr_addr),
        .src_wr_data       (src_wr_data),
        .cfg_valid         (cfg_valid),
        .cfg_kind          (cfg_kind),
        .cfg_copy          (cfg_copy),
        .cfg_addr          (cfg_addr),
        .cfg_data          (cfg_data)
    );

endmodule
