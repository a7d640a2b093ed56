// ============================================================================
// stl_csr_edit.v : shadow store writes and configuration bus words
// ============================================================================
`include "stl_defs.vh"

module stl_csr_edit #(
    parameter HAS_FTAB = 1,
    parameter SLOT_W   = 12,
    parameter POOL_W   = 8
) (
    input  wire                        clk,
    input  wire                        rst,

    // Engine steps
    input  wire                        pool_set_en,
    input  wire                        pool_key_en,
    input  wire                        add_slot_en,
    input  wire                        add_tslot_en,
    input  wire                        add_src_en,
    input  wire                        member_en,
    input  wire                        unmap_src_en,
    input  wire                        walk_en,
    input  wire                        commit_end_en,

    // Command and the records read for it
    input  wire [63:0]                 command,
    input  wire [POOL_W-1:0]           pool,
    input  wire [POOL_W+76:0]          slot_record,
    input  wire [`STL_PREC_W-1:0]    pool_params,
    input  wire [32*`STL_CFGR_ENTRY_W-1:0] source_row,
    input  wire [32*`STL_CFGR_ENTRY_W-1:0] unmap_row,
    input  wire [SLOT_W-1:0]           commit_unmap_slot,
    input  wire                        add_copy,
    input  wire                        member_copy,
    output reg                         source_free,

    // Commit walk
    input  wire                        walk_wr_en,
    input  wire [SLOT_W-1:0]           walk_wr_addr,
    input  wire [POOL_W+76:0]          walk_wr_data,
    input  wire [SLOT_W+44:0]          walk_pool_record,
    input  wire                        walk_bus_valid,
    input  wire [`STL_CFG_KIND_W-1:0]  walk_bus_kind,
    input  wire                        walk_bus_copy,
    input  wire [`STL_CFG_ADDR_W-1:0]  walk_bus_addr,
    input  wire [`STL_CFG_DATA_W-1:0]  walk_bus_data,

    // Store writes
    output reg                         slot_wr_en,
    output reg  [SLOT_W-1:0]           slot_wr_addr,
    output reg  [POOL_W+76:0]          slot_wr_data,
    output reg                         state_wr_en,
    output reg  [SLOT_W+44:0]          state_wr_data,
    output reg                         param_wr_en,
    output reg  [`STL_PREC_W-1:0]    param_wr_data,
    output reg                         src_wr_en,
    output reg  [8:0]                  src_wr_addr,
    output reg  [32*`STL_CFGR_ENTRY_W-1:0] src_wr_data,

    // Configuration bus
    output reg                         cfg_valid,
    output reg  [`STL_CFG_KIND_W-1:0]  cfg_kind,
    output reg                         cfg_copy,
    output reg  [`STL_CFG_ADDR_W-1:0]  cfg_addr,
    output reg  [`STL_CFG_DATA_W-1:0]  cfg_data
);

    localparam SRC_ROW_W    = 9;
    localparam SRC_COL_W    = 12 - SRC_ROW_W;
    localparam SRC_ENTRY_W  = `STL_CFGR_ENTRY_W;
    localparam SRC_W        = 4 * SRC_ENTRY_W;
    localparam SRC_ROW_BITS = (1 << SRC_COL_W) * SRC_W;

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

    // Pool parameters (command bits 59:24) with the key settings above them
    localparam PP_W      = `STL_PSET_W;
    localparam PK_W      = `STL_PKEY_W;

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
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
        input [POOL_W-1:0] slot_pool;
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
            slot_word[10 +: POOL_W]     = slot_pool;
            slot_word[`STL_CFGS_RESET]  = reset;
            slot_word[`STL_CFGS_INPOOL] = inpool;
            slot_word[`STL_CFGS_LIMIT]  = limit;
            slot_word[`STL_CFGS_RAMP]   = ramp;
            slot_word[`STL_CFGS_CLEAR]  = clear;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Command fields and records
    // ------------------------------------------------------------------------
    wire              op_down      = (command[`STL_CMD_OP] == `STL_OP_MEMBER_DOWN);
    wire              op_commit    = (command[`STL_CMD_OP] == `STL_OP_EPOCH_COMMIT);
    wire [SLOT_W-1:0] cmd_slot     = command[SLOT_W-1:0];
    wire [PP_W-1:0]   ps_params    = command[59:24];

    wire [7:0]        ma_weight    = command[`STL_MA_WEIGHT];
    wire [11:0]       ma_src       = command[`STL_MA_SRC];
    wire              ma_src_valid = command[`STL_MA_SRC_VALID];
    wire [15:0]       ma_limit     = command[`STL_MA_LIMIT];
    wire [2:0]        ma_ramp      = command[`STL_MA_RAMP];

    // Slot bits above SLOT_W, read by the checks only
    wire              unused_slot_bits = &{1'b0, command[11:10]};

    wire [1:0]        rec_admin    = slot_record[SR_ADMIN +: 2];
    wire [7:0]        rec_weight   = slot_record[SR_WEIGHT +: 8];
    wire [POOL_W-1:0] rec_pool     = slot_record[SR_POOL +: POOL_W];
    wire [11:0]       rec_src      = slot_record[SR_SRC +: 12];
    wire [15:0]       rec_limit    = slot_record[SR_LIMIT +: 16];
    wire [2:0]        rec_ramp     = slot_record[SR_RAMP +: 3];

    // Key settings in descriptor order. The depth enable is kept inverted,
    // so that the zeros of the initialization sweep read as depth alone.
    wire [PK_W-1:0]   key_record   = {command[`STL_PK_ECN_HYST], command[`STL_PK_ECN_ALPHA],
                                      command[`STL_PK_GAIN], command[`STL_PK_ECN],
                                      !command[`STL_PK_DEPTH]};

    // A slot added again after it has retired starts its flow count afresh
    wire              add_clear    = (HAS_FTAB != 0) && (rec_admin == `STL_ADMIN_DOWN);

    // ------------------------------------------------------------------------
    // Source mapping
    // ------------------------------------------------------------------------
    // MEMBER_ADD takes the first free entry of its source. MEMBER_DOWN and a
    // commit that makes a mapped slot absent clear the slot's entry.
    wire [SLOT_W-1:0]    unmap_slot  = op_commit ? commit_unmap_slot : cmd_slot;
    wire [SRC_COL_W-1:0] src_col     = ma_src[SRC_COL_W-1:0];
    wire [SRC_ROW_W-1:0] src_row     = ma_src[11:SRC_COL_W];
    wire [SRC_W-1:0]     src_entry   = source_row[src_col * SRC_W +: SRC_W];
    wire [SRC_COL_W-1:0] unmap_col   = rec_src[SRC_COL_W-1:0];
    wire [SRC_ROW_W-1:0] unmap_at    = rec_src[11:SRC_COL_W];
    wire [SRC_W-1:0]     unmap_entry = unmap_row[unmap_col * SRC_W +: SRC_W];

    reg  [SRC_W-1:0]        src_entry_added;
    reg  [SRC_W-1:0]        src_entry_removed;
    reg  [SRC_ROW_BITS-1:0] unmap_row_next;
    integer e;

    always @(*) begin
        src_entry_added   = src_entry;
        src_entry_removed = unmap_entry;
        source_free       = 1'b0;
        for (e = 0; e < 4; e = e + 1) begin
            if (!src_entry[e * SRC_ENTRY_W + SRC_ENTRY_W - 1] && !source_free) begin
                src_entry_added[e * SRC_ENTRY_W +: SRC_ENTRY_W] = source_entry(cmd_slot);
                source_free = 1'b1;
            end
            if (unmap_entry[e * SRC_ENTRY_W +: SRC_ENTRY_W] == source_entry(unmap_slot)) begin
                src_entry_removed[e * SRC_ENTRY_W + SRC_ENTRY_W - 1] = 1'b0;
            end
        end
        unmap_row_next = unmap_row;
        unmap_row_next[unmap_col * SRC_W +: SRC_W] = src_entry_removed;
    end

    // ------------------------------------------------------------------------
    // Store writes
    // ------------------------------------------------------------------------
    always @(*) begin
        slot_wr_en    = 1'b0;
        slot_wr_addr  = cmd_slot;
        slot_wr_data  = slot_record;
        state_wr_en   = commit_end_en;
        state_wr_data = walk_pool_record;
        param_wr_en   = pool_set_en || pool_key_en;
        param_wr_data = pool_params;
        src_wr_en     = 1'b0;
        src_wr_addr   = src_row;
        src_wr_data   = source_row;

        // POOL_SET and POOL_KEY each keep the other's half of the row
        if (pool_set_en) begin
            param_wr_data[PP_W-1:0] = ps_params;
        end
        if (pool_key_en) begin
            param_wr_data[PP_W +: PK_W] = key_record;
        end

        if (add_slot_en) begin
            slot_wr_en = 1'b1;
            slot_wr_data = {SR_W{1'b0}};
            slot_wr_data[SR_ADMIN +: 2]     = `STL_ADMIN_UP;
            slot_wr_data[SR_WEIGHT +: 8]    = ma_weight;
            slot_wr_data[SR_POOL +: POOL_W] = pool;
            slot_wr_data[SR_SRC +: 12]      = ma_src;
            slot_wr_data[SR_SRCV]           = ma_src_valid;
            slot_wr_data[SR_LIMIT +: 16]    = ma_limit;
            slot_wr_data[SR_RAMP +: 3]      = ma_ramp;
        end

        if (add_tslot_en) begin
            src_wr_en = ma_src_valid;
            src_wr_data[src_col * SRC_W +: SRC_W] = src_entry_added;
        end

        if (member_en) begin
            slot_wr_en = 1'b1;
            slot_wr_data[SR_ADMIN +: 2] = op_down ? `STL_ADMIN_DOWN : `STL_ADMIN_DRAIN;
            if (op_down) begin
                slot_wr_data[SR_SRCV] = 1'b0;
                slot_wr_data[SR_STV]  = 1'b0;
                slot_wr_data[SR_STP]  = 1'b0;
            end
        end

        if (unmap_src_en) begin
            src_wr_en   = 1'b1;
            src_wr_addr = unmap_at;
            src_wr_data = unmap_row_next;
        end

        if (walk_en) begin
            slot_wr_en   = walk_wr_en;
            slot_wr_addr = walk_wr_addr;
            slot_wr_data = walk_wr_data;
        end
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

        if (add_slot_en) begin
            bus_valid = 1'b1;
            bus_kind  = `STL_CFG_SLOT;
            bus_copy  = add_copy;
            bus_addr  = slot_addr(cmd_slot);
            bus_data  = slot_word(`STL_ADMIN_UP, ma_weight, pool, 1'b1, 1'b1,
                                  ma_limit, ma_ramp, add_clear);
        end

        if (add_tslot_en) begin
            bus_valid = 1'b1;
            bus_kind  = `STL_CFG_TSLOT;
            bus_addr  = slot_addr(cmd_slot);
            bus_data  = {`STL_CFG_DATA_W{1'b0}};
            bus_data[POOL_W-1:0]         = pool;
            bus_data[`STL_CFGT_ASSIGNED] = 1'b1;
        end

        if (add_src_en) begin
            bus_valid = 1'b1;
            bus_kind  = `STL_CFG_SRC;
            bus_addr  = {4'd0, ma_src};
            bus_data  = {`STL_CFG_DATA_W{1'b0}};
            bus_data[SRC_W-1:0] = src_entry_added;
        end

        if (member_en) begin
            bus_valid = 1'b1;
            bus_kind  = `STL_CFG_SLOT;
            bus_copy  = member_copy;
            bus_addr  = slot_addr(cmd_slot);
            bus_data  = slot_word(op_down ? `STL_ADMIN_DOWN : `STL_ADMIN_DRAIN,
                                  rec_weight, rec_pool, 1'b0, 1'b1, rec_limit, rec_ramp, 1'b0);
        end

        if (unmap_src_en) begin
            bus_valid = 1'b1;
            bus_kind  = `STL_CFG_SRC;
            bus_addr  = {4'd0, rec_src};
            bus_data  = {`STL_CFG_DATA_W{1'b0}};
            bus_data[SRC_W-1:0] = src_entry_removed;
        end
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
