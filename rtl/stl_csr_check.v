// ============================================================================
// stl_csr_check.v : command checks in the order of their error codes
// ============================================================================
`include "stl_defs.vh"

module stl_csr_check #(
    parameter HAS_TREE   = 1,
    parameter HAS_WEIGHT = 1,
    parameter HAS_FTAB   = 1,
    parameter SLOT_W     = 12,
    parameter POOL_W     = 8
) (
    input  wire              clk,
    input  wire              check_en,
    input  wire [63:0]       command,

    // Shadow and active state of the named slot, shadow state of its pool
    input  wire [1:0]        slot_admin,
    input  wire              slot_live,
    input  wire              stamp_valid,
    input  wire              stamp_pending,
    input  wire [31:0]       slot_stamp,
    input  wire [31:0]       pool_stamp,
    input  wire [31:0]       scan_passes,
    input  wire              source_free,

    // Shadow range of the named pool
    input  wire              range_set,
    input  wire [SLOT_W-1:0] range_base,
    input  wire [3:0]        range_size,
    input  wire              range_overlap,

    output wire [7:0]        code
);

    // ------------------------------------------------------------------------
    // Command fields
    // ------------------------------------------------------------------------
    wire [3:0]        op          = command[`STL_CMD_OP];
    wire              op_pool_set = (op == `STL_OP_POOL_SET);
    wire              op_add      = (op == `STL_OP_MEMBER_ADD);
    wire              op_drain    = (op == `STL_OP_MEMBER_DRAIN);
    wire              op_down     = (op == `STL_OP_MEMBER_DOWN);
    wire              op_commit   = (op == `STL_OP_EPOCH_COMMIT);
    wire              op_pool_key = (op == `STL_OP_POOL_KEY);

    wire [7:0]        pool_field  = op_add ? command[`STL_MA_POOL] : command[`STL_PS_POOL];
    wire [11:0]       slot_field  = command[`STL_MA_SLOT];
    wire [11:0]       base_field  = command[`STL_PS_BASE];
    wire [3:0]        size_field  = command[`STL_PS_SIZE_LOG];
    wire [SLOT_W-1:0] slot        = slot_field[SLOT_W-1:0];
    wire [SLOT_W-1:0] base        = base_field[SLOT_W-1:0];
    wire [15:0]       limit_field = command[`STL_MA_LIMIT];
    wire [2:0]        ramp_field  = command[`STL_MA_RAMP];

    wire              pool_high   = ({24'd0, pool_field} >= (1 << POOL_W));
    wire              slot_high   = ({20'd0, slot_field} >= (1 << SLOT_W));
    wire              base_high   = ({20'd0, base_field} >= (1 << SLOT_W));
    wire [SLOT_W-1:0] size_mask   = ~({SLOT_W{1'b1}} << size_field);
    wire [SLOT_W-1:0] range_mask  = ~({SLOT_W{1'b1}} << range_size);
    wire              in_range    = ((slot ^ range_base) & ~range_mask) == {SLOT_W{1'b0}};
    wire [31:0]       down_stamp  = stamp_pending ? pool_stamp : slot_stamp;

    // Fields that no check reads
    wire              unused_fields = &{1'b0, command[39:28]};

    // ------------------------------------------------------------------------
    // Condition flags
    // ------------------------------------------------------------------------
    reg        bad_opcode_reg;
    reg        bad_pool_reg;
    reg        bad_key_reg;
    reg        bad_align_reg;
    reg        bad_overlap_reg;
    reg        bad_unsupported_reg;
    reg        bad_slot_reg;
    reg        bad_weight_reg;
    reg        bad_ramp_reg;
    reg        bad_source_reg;
    reg        bad_member_reg;
    reg        down_add_reg;
    reg        down_unfolded_reg;
    reg        bad_exists_reg;
    reg [31:0] passes_since_reg;

    always @(posedge clk) begin
        if (check_en) begin
            bad_opcode_reg      <= (op == 4'd0) || (op > `STL_OP_POOL_KEY);
            bad_pool_reg        <= (op_pool_set || op_add || op_commit || op_pool_key) && pool_high ||
                                   op_commit && !range_set;
            bad_key_reg         <= op_pool_key && !command[`STL_PK_DEPTH] && !command[`STL_PK_ECN];
            bad_align_reg       <= op_pool_set &&
                                   (({28'd0, size_field} > SLOT_W) || base_high ||
                                    ((base & size_mask) != {SLOT_W{1'b0}}));
            bad_overlap_reg     <= op_pool_set && range_overlap;
            bad_unsupported_reg <= op_pool_set &&
                                   ((command[`STL_PS_POLICY] == `STL_POLICY_LL) && (HAS_TREE == 0) ||
                                    command[`STL_PS_WEIGHTED] && (HAS_WEIGHT == 0) ||
                                    (command[`STL_PS_DSEL] == 2'd3) ||
                                    command[51] ||
                                    (command[`STL_PS_GAP] != 8'd0) && (HAS_FTAB == 0)) ||
                                   op_add && (HAS_FTAB == 0) &&
                                   ((limit_field != 16'd0) || (ramp_field != 3'd0));
            bad_slot_reg        <= (op_add || op_drain || op_down) && slot_high ||
                                   op_add && !(range_set && in_range);
            bad_weight_reg      <= op_add && (command[`STL_MA_WEIGHT] == 8'd0);
            bad_ramp_reg        <= op_add && (ramp_field != 3'd0) && (limit_field == 16'd0);
            bad_source_reg      <= op_add && command[`STL_MA_SRC_VALID] && !source_free;
            bad_member_reg      <= (op_drain || op_down) &&
                                   ((slot_admin == `STL_ADMIN_ABSENT) || (slot_admin == `STL_ADMIN_DOWN));
            down_add_reg        <= (HAS_FTAB != 0) && op_add && (slot_admin == `STL_ADMIN_DOWN);
            down_unfolded_reg   <= !stamp_valid && !stamp_pending;
            bad_exists_reg      <= op_add &&
                                   ((slot_admin == `STL_ADMIN_UP) || (slot_admin == `STL_ADMIN_DRAIN) ||
                                    slot_live);
            passes_since_reg    <= scan_passes - down_stamp;
        end
    end

    // ------------------------------------------------------------------------
    // First failing check
    // ------------------------------------------------------------------------
    // A slot taken down retires two scan passes after the fold of its commit
    wire bad_retiring = down_add_reg && (down_unfolded_reg || (passes_since_reg < 32'd2));

    assign code = bad_opcode_reg      ? `STL_ERR_OPCODE      :
                  bad_pool_reg        ? `STL_ERR_POOL        :
                  bad_key_reg         ? `STL_ERR_KEY         :
                  bad_align_reg       ? `STL_ERR_ALIGN       :
                  bad_overlap_reg     ? `STL_ERR_OVERLAP     :
                  bad_unsupported_reg ? `STL_ERR_UNSUPPORTED :
                  bad_slot_reg        ? `STL_ERR_SLOT_RANGE  :
                  bad_weight_reg      ? `STL_ERR_WEIGHT      :
                  bad_ramp_reg        ? `STL_ERR_RAMP        :
                  bad_source_reg      ? `STL_ERR_SOURCE_FULL :
                  bad_member_reg      ? `STL_ERR_NOT_MEMBER  :
                  bad_retiring        ? `STL_ERR_RETIRING    :
                  bad_exists_reg      ? `STL_ERR_EXISTS      :
                                        `STL_ERR_NONE;

endmodule
