// ============================================================================
// stl_csr_walk.v : commit walk over the slots of a pool
// ============================================================================
`include "stl_defs.vh"

module stl_csr_walk #(
    parameter HAS_TREE = 1,
    parameter HAS_FTAB = 1,
    parameter SLOT_W   = 12,
    parameter POOL_W   = 8
) (
    input  wire                        clk,
    input  wire                        rst,

    // Engine steps
    input  wire                        setup_en,
    input  wire                        rebuild_en,
    input  wire                        desc_en,
    input  wire                        dirty_en,
    input  wire                        fold_en,
    input  wire                        wait_over,
    input  wire                        walk_hold,
    output wire                        walk_idle,

    // Commit parameters, taken at setup
    input  wire [POOL_W-1:0]           setup_pool,
    input  wire [SLOT_W-1:0]           setup_base,
    input  wire [3:0]                  setup_size,
    input  wire                        old_valid,
    input  wire [SLOT_W-1:0]           old_base,
    input  wire [3:0]                  old_size,
    input  wire [7:0]                  setup_epoch,
    input  wire [31:0]                 old_stamp,
    input  wire [35:0]                 params,
    input  wire [`STL_PKEY_W-1:0]      key_settings,
    input  wire [31:0]                 scan_passes,

    // Slot store
    output wire                        slot_rd_en,
    output wire [SLOT_W-1:0]           slot_rd_addr,
    input  wire [POOL_W+76:0]          slot_rd_data,
    output reg                         slot_wr_en,
    output wire [SLOT_W-1:0]           slot_wr_addr,
    output reg  [POOL_W+76:0]          slot_wr_data,
    output wire [SLOT_W+44:0]          pool_record,

    // Source mapping of a slot made absent
    output wire                        unmap_req,
    output wire [SLOT_W-1:0]           unmap_slot,
    output wire [POOL_W+76:0]          unmap_record,

    // Configuration bus
    output reg                         bus_valid,
    output reg  [`STL_CFG_KIND_W-1:0]  bus_kind,
    output reg                         bus_copy,
    output reg  [`STL_CFG_ADDR_W-1:0]  bus_addr,
    output reg  [`STL_CFG_DATA_W-1:0]  bus_data
);

    localparam ROW_W = SLOT_W - `STL_BANK_W;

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

    // Pool parameters, kept as command bits 59:24
    localparam PP_POLICY   = `STL_PS_POLICY - 24;
    localparam PP_DSEL     = PP_POLICY + 1;
    localparam PP_WEIGHTED = PP_DSEL + 2;
    localparam PP_ALPHA    = PP_WEIGHTED + 1;
    localparam PP_HYST     = PP_ALPHA + 4;
    localparam PP_STALE    = PP_HYST + 4;
    localparam PP_GAP      = PP_STALE + 16;

    // Key settings, in descriptor order
    localparam PK_DEPTH     = `STL_PKEY_DEPTH;
    localparam PK_ECN       = `STL_PKEY_ECN;
    localparam PK_GAIN      = `STL_PKEY_GAIN;
    localparam PK_ECN_ALPHA = `STL_PKEY_ECN_ALPHA;
    localparam PK_ECN_HYST  = `STL_PKEY_ECN_HYST;

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    function [SLOT_W-1:0] size_mask;
        input [3:0] size;
        begin
            size_mask = ~({SLOT_W{1'b1}} << size);
        end
    endfunction

    function in_range;
        input [SLOT_W-1:0] slot;
        input [SLOT_W-1:0] base;
        input [3:0]        size;
        begin
            in_range = ((slot ^ base) & ~size_mask(size)) == {SLOT_W{1'b0}};
        end
    endfunction

    function [`STL_CFG_ADDR_W-1:0] slot_addr;
        input [SLOT_W-1:0] slot;
        begin
            slot_addr = {`STL_CFG_ADDR_W{1'b0}};
            slot_addr[SLOT_W-1:0] = slot;
        end
    endfunction

    function [`STL_CFG_DATA_W-1:0] slot_word;
        input [1:0]        admin;
        input [7:0]        weight;
        input [POOL_W-1:0] pool;
        input              inpool;
        input [15:0]       limit;
        input [2:0]        ramp;
        begin
            slot_word = {`STL_CFG_DATA_W{1'b0}};
            slot_word[`STL_CFGS_ADMIN]  = admin;
            slot_word[`STL_CFGS_WEIGHT] = weight;
            slot_word[`STL_CFGS_POOL]   = 8'd0;
            slot_word[10 +: POOL_W]     = pool;
            slot_word[`STL_CFGS_INPOOL] = inpool;
            slot_word[`STL_CFGS_LIMIT]  = limit;
            slot_word[`STL_CFGS_RAMP]   = ramp;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Walk registers
    // ------------------------------------------------------------------------
    // A commit walks the union of the old and new range twice (rebuild and
    // fold) and the new range once (dirty). Disjoint ranges are two segments.
    reg [POOL_W-1:0]  cm_pool_reg;
    reg [SLOT_W-1:0]  cm_new_base_reg;
    reg [3:0]         cm_new_size_reg;
    reg               cm_old_valid_reg;
    reg [SLOT_W-1:0]  cm_old_base_reg;
    reg [3:0]         cm_old_size_reg;
    reg [7:0]         cm_epoch_reg;
    reg [31:0]        cm_stamp_reg;
    reg [SLOT_W-1:0]  seg_base_reg [0:1];
    reg [3:0]         seg_size_reg [0:1];
    reg               seg_two_reg;

    reg               walk_run_reg;
    reg               walk_seg_reg;
    reg [SLOT_W-1:0]  walk_base_reg;
    reg [SLOT_W-1:0]  walk_mask_reg;
    reg [SLOT_W-1:0]  walk_offset_reg;
    wire [SLOT_W-1:0] walk_slot = walk_base_reg | walk_offset_reg;
    wire              walk_last = (walk_offset_reg == walk_mask_reg);

    reg               p1_valid_reg;
    reg [SLOT_W-1:0]  p1_slot_reg;
    reg               p1_new_reg;
    reg               p1_old_reg;
    reg               p2_valid_reg;
    reg [SLOT_W-1:0]  p2_slot_reg;
    reg               p2_new_reg;
    reg               p2_old_reg;
    reg [SR_W-1:0]    p2_rec_reg;

    reg [`STL_LEN_W-1:0]  len_reg [0:`STL_BANKS-1];
    reg [SLOT_W:0]        up_count_reg;

    wire walk_active = rebuild_en || fold_en || dirty_en;
    wire fold_start  = dirty_en && walk_idle && wait_over;

    assign walk_idle = !walk_run_reg && !p1_valid_reg && !p2_valid_reg;

    wire [SLOT_W-1:0] cm_new_mask = size_mask(cm_new_size_reg);
    wire              ranges_meet = ((setup_base ^ old_base) &
                                     ~(size_mask(setup_size) | size_mask(old_size))) == {SLOT_W{1'b0}};
    wire              old_covers  = ranges_meet && old_valid && (old_size > setup_size);

    // Second-pass data of the slot in stage 2
    wire [1:0]        p2_admin  = p2_rec_reg[SR_ADMIN +: 2];
    wire [7:0]        p2_weight = p2_rec_reg[SR_WEIGHT +: 8];
    wire [15:0]       p2_limit  = p2_rec_reg[SR_LIMIT +: 16];
    wire [2:0]        p2_ramp   = p2_rec_reg[SR_RAMP +: 3];
    wire              p2_owned  = (p2_rec_reg[SR_POOL +: POOL_W] == cm_pool_reg);
    wire              p2_member = p2_owned && (p2_admin != `STL_ADMIN_ABSENT);
    wire              p2_up     = p2_owned && (p2_admin == `STL_ADMIN_UP);
    wire [2:0]        p2_bank   = p2_slot_reg[`STL_BANK_W-1:0];
    wire [ROW_W-1:0]  p2_row    = p2_slot_reg[SLOT_W-1:`STL_BANK_W];
    wire [ROW_W-1:0]  list_row  = cm_new_base_reg[SLOT_W-1:`STL_BANK_W] + len_reg[p2_bank][ROW_W-1:0];

    // Rebuild turns a slot absent when it is no member in the new range or
    // leaves the range, and the engine then removes its source mapping.
    wire              p2_taken  = p2_new_reg && !p2_member;
    wire              p2_leaves = !p2_new_reg && p2_owned;

    assign unmap_req    = rebuild_en && p2_valid_reg && (p2_taken || p2_leaves) && p2_rec_reg[SR_SRCV];
    assign unmap_slot   = p2_slot_reg;
    assign unmap_record = p2_rec_reg;

    // The walk stops while a mapping is removed. Stage 1 keeps its slot and
    // reads it again, so its record is on the read port when the walk resumes.
    wire hold = walk_hold || unmap_req;

    assign slot_rd_en   = hold ? p1_valid_reg : walk_run_reg;
    assign slot_rd_addr = hold ? p1_slot_reg : walk_slot;

    integer b;
    integer k;

    // ------------------------------------------------------------------------
    // Walk and pipeline
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            walk_run_reg <= 1'b0;
            p1_valid_reg <= 1'b0;
            p2_valid_reg <= 1'b0;
        end else if (hold) begin
            p2_valid_reg <= 1'b0;
        end else begin
            if (setup_en || desc_en || fold_start) begin
                walk_run_reg    <= 1'b1;
                walk_seg_reg    <= 1'b0;
                walk_offset_reg <= {SLOT_W{1'b0}};
                if (desc_en) begin
                    walk_base_reg <= cm_new_base_reg;
                    walk_mask_reg <= cm_new_mask;
                end else if (setup_en) begin
                    walk_base_reg <= old_covers ? old_base : setup_base;
                    walk_mask_reg <= size_mask(old_covers ? old_size : setup_size);
                end else begin
                    walk_base_reg <= seg_base_reg[0];
                    walk_mask_reg <= size_mask(seg_size_reg[0]);
                end
            end else if (walk_active && walk_run_reg) begin
                walk_offset_reg <= walk_offset_reg + 1'b1;
                if (walk_last) begin
                    if (!walk_seg_reg && seg_two_reg && !dirty_en) begin
                        walk_seg_reg    <= 1'b1;
                        walk_base_reg   <= seg_base_reg[1];
                        walk_mask_reg   <= size_mask(seg_size_reg[1]);
                        walk_offset_reg <= {SLOT_W{1'b0}};
                    end else begin
                        walk_run_reg <= 1'b0;
                    end
                end
            end

            p1_valid_reg <= walk_run_reg && (rebuild_en || fold_en);
            p2_valid_reg <= p1_valid_reg;
        end
    end

    always @(posedge clk) begin
        if (!hold) begin
            p1_slot_reg <= walk_slot;
            p1_new_reg  <= in_range(walk_slot, cm_new_base_reg, cm_new_size_reg);
            p1_old_reg  <= cm_old_valid_reg && in_range(walk_slot, cm_old_base_reg, cm_old_size_reg);
        end
        p2_slot_reg <= p1_slot_reg;
        p2_new_reg  <= p1_new_reg;
        p2_old_reg  <= p1_old_reg;
        p2_rec_reg  <= slot_rd_data;
    end

    // ------------------------------------------------------------------------
    // Commit parameters
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (setup_en) begin
            cm_pool_reg      <= setup_pool;
            cm_new_base_reg  <= setup_base;
            cm_new_size_reg  <= setup_size;
            cm_old_valid_reg <= old_valid;
            cm_old_base_reg  <= old_base;
            cm_old_size_reg  <= old_size;
            cm_epoch_reg     <= setup_epoch;
            cm_stamp_reg     <= old_stamp;
            seg_base_reg[0]  <= setup_base;
            seg_size_reg[0]  <= setup_size;
            seg_base_reg[1]  <= old_base;
            seg_size_reg[1]  <= old_size;
            seg_two_reg      <= old_valid && !ranges_meet;
            if (old_covers) begin
                seg_base_reg[0] <= old_base;
                seg_size_reg[0] <= old_size;
            end
        end
    end

    // Member lists of the new copy
    always @(posedge clk) begin
        if (setup_en) begin
            for (b = 0; b < `STL_BANKS; b = b + 1) begin
                len_reg[b] <= {`STL_LEN_W{1'b0}};
            end
            up_count_reg <= {(SLOT_W + 1){1'b0}};
        end else if (rebuild_en && p2_valid_reg && p2_new_reg && p2_up) begin
            len_reg[p2_bank] <= len_reg[p2_bank] + 1'b1;
            up_count_reg     <= up_count_reg + 1'b1;
        end
    end

    // Pool state written when the commit ends
    assign pool_record = {scan_passes, cm_new_size_reg, cm_new_base_reg, cm_epoch_reg, 1'b1};

    // ------------------------------------------------------------------------
    // Slot record writes
    // ------------------------------------------------------------------------
    reg [SR_W-1:0] slot_new;

    assign slot_wr_addr = p2_slot_reg;

    always @(*) begin
        slot_new = p2_rec_reg;
        if (rebuild_en) begin
            // A slot of the new range that is no member here is taken over
            // as absent, and a slot that leaves the range turns absent.
            if (p2_taken) begin
                slot_new[SR_ADMIN +: 2]     = `STL_ADMIN_ABSENT;
                slot_new[SR_POOL +: POOL_W] = cm_pool_reg;
                slot_new[SR_SRCV]           = 1'b0;
            end else if (p2_leaves) begin
                slot_new[SR_ADMIN +: 2]     = `STL_ADMIN_ABSENT;
                slot_new[SR_SRCV]           = 1'b0;
            end

            // Up or draining in the epoch this commit makes active
            slot_new[SR_LIVE] = p2_new_reg && p2_member && (p2_admin != `STL_ADMIN_DOWN);
        end else if (fold_en) begin
            // A slot taken down by this commit is only marked here. Its stamp
            // is the pass count recorded when this fold ends, which the next
            // fold of the pool copies into the slot.
            if (p2_new_reg && p2_owned) begin
                if (p2_rec_reg[SR_STP]) begin
                    slot_new[SR_STAMP +: 32] = cm_stamp_reg;
                    slot_new[SR_STV]         = 1'b1;
                    slot_new[SR_STP]         = 1'b0;
                end else if ((p2_admin == `STL_ADMIN_DOWN) && !p2_rec_reg[SR_STV]) begin
                    slot_new[SR_STP]         = 1'b1;
                end
            end
        end
        slot_wr_en   = (rebuild_en || fold_en) && p2_valid_reg && (slot_new != p2_rec_reg);
        slot_wr_data = slot_new;
    end

    // ------------------------------------------------------------------------
    // Configuration bus
    // ------------------------------------------------------------------------
    always @(*) begin
        bus_valid = 1'b0;
        bus_kind  = `STL_CFG_SLOT;
        bus_copy  = 1'b0;
        bus_addr  = {`STL_CFG_ADDR_W{1'b0}};
        bus_data  = {`STL_CFG_DATA_W{1'b0}};

        if (rebuild_en) begin
            bus_copy = cm_epoch_reg[0];
            if (p2_new_reg && p2_up) begin
                bus_valid = p2_valid_reg;
                bus_kind  = `STL_CFG_LIST;
                bus_addr[`STL_CFGL_BANK] = p2_bank;
                bus_addr[ROW_W-1:0]      = list_row;
                bus_data[ROW_W-1:0]      = p2_row;
            end else if (p2_new_reg && (!p2_old_reg || !p2_owned)) begin
                bus_valid = p2_valid_reg;
                bus_addr  = slot_addr(p2_slot_reg);
                bus_data  = slot_word(p2_member ? p2_admin : `STL_ADMIN_ABSENT,
                                      p2_weight, cm_pool_reg, 1'b1, p2_limit, p2_ramp);
            end else if (p2_leaves) begin
                bus_valid = p2_valid_reg;
                bus_addr  = slot_addr(p2_slot_reg);
                bus_data  = slot_word(`STL_ADMIN_ABSENT, p2_weight, cm_pool_reg, 1'b0,
                                      p2_limit, p2_ramp);
            end
        end

        if (desc_en) begin
            bus_valid = 1'b1;
            bus_kind  = `STL_CFG_DESC;
            bus_addr[POOL_W-1:0] = cm_pool_reg;
            bus_data[`STL_DESC_VALID]     = 1'b1;
            bus_data[`STL_DESC_EPOCH]     = cm_epoch_reg;
            bus_data[`STL_DESC_BASE]      = 12'd0;
            bus_data[9 +: SLOT_W]         = cm_new_base_reg;
            bus_data[`STL_DESC_SIZE_LOG]  = cm_new_size_reg;
            bus_data[`STL_DESC_POLICY]    = params[PP_POLICY];
            bus_data[`STL_DESC_DSEL]      = params[PP_DSEL +: 2];
            bus_data[`STL_DESC_WEIGHTED]  = params[PP_WEIGHTED];
            bus_data[`STL_DESC_ALPHA]     = params[PP_ALPHA +: 4];
            bus_data[`STL_DESC_HYST]      = params[PP_HYST +: 4];
            bus_data[`STL_DESC_STALE]     = params[PP_STALE +: 16];
            bus_data[`STL_DESC_GAP]       = params[PP_GAP +: `STL_GAP_W];
            bus_data[`STL_DESC_KEY_DEPTH] = key_settings[PK_DEPTH];
            bus_data[`STL_DESC_KEY_ECN]   = key_settings[PK_ECN];
            bus_data[`STL_DESC_GAIN]      = key_settings[PK_GAIN +: 4];
            bus_data[`STL_DESC_ECN_ALPHA] = key_settings[PK_ECN_ALPHA +: 4];
            bus_data[`STL_DESC_ECN_HYST]  = key_settings[PK_ECN_HYST +: 4];
            for (k = 0; k < `STL_BANKS; k = k + 1) begin
                bus_data[`STL_DESC_LENS_LSB + k * `STL_LEN_W +: `STL_LEN_W] = len_reg[k];
            end
            bus_data[133 +: SLOT_W + 1] = up_count_reg;
        end

        // The connection unit starts a ramp at the slot's dirty word
        if (dirty_en && ((HAS_TREE != 0) || (HAS_FTAB != 0))) begin
            bus_valid = walk_run_reg;
            bus_kind  = `STL_CFG_DIRTY;
            bus_addr  = slot_addr(walk_slot);
        end

        if (fold_en) begin
            bus_copy = !cm_epoch_reg[0];
            if (p2_new_reg || p2_owned) begin
                bus_valid = p2_valid_reg;
                bus_addr  = slot_addr(p2_slot_reg);
                bus_data  = slot_word(p2_admin, p2_weight, cm_pool_reg, p2_new_reg,
                                      p2_limit, p2_ramp);
            end
        end
    end

endmodule
