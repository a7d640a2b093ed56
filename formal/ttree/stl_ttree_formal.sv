// ============================================================================
// stl_ttree_formal.sv : proof harness of the tree, 8 slots, 2 pools
// ============================================================================
`include "stl_defs.vh"

module stl_ttree_formal (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    upd_valid,
    input  wire [2:0]              upd_slot,
    input  wire [`STL_LEVEL_W-1:0] upd_level_free,
    input  wire [`STL_TVAL_W-1:0]  upd_value,
    input  wire                    root_pool,
    input  wire [2:0]              base_free0,
    input  wire [2:0]              base_free1,
    input  wire [1:0]              size_free0,
    input  wire [1:0]              size_free1
);

    localparam SLOT_W  = 3;
    localparam POOL_W  = 1;
    localparam STAGES  = 2 * SLOT_W + 2;
    localparam NODE_W  = `STL_NODE_W;
    localparam TVAL_W  = `STL_TVAL_W;
    localparam [TVAL_W-1:0] IDLE_VALUE = {`STL_CLASS_OUT, {`STL_LOAD_W{1'b1}}};

    // ------------------------------------------------------------------------
    // Reset at the first clock
    // ------------------------------------------------------------------------
    reg started = 1'b0;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    always @(*) begin
        if (!started) begin
            assume (rst);
        end
    end

    // ------------------------------------------------------------------------
    // Pool geometry, chosen in reset and held
    // ------------------------------------------------------------------------
    reg [2:0] base0;
    reg [2:0] base1;
    reg [1:0] size0;
    reg [1:0] size1;

    always @(posedge clk) begin
        if (rst) begin
            base0 <= base_free0;
            base1 <= base_free1;
            size0 <= size_free0;
            size1 <= size_free1;
        end
    end

    function automatic in_range(input [2:0] slot, input [2:0] base, input [1:0] size_log);
        in_range = ((slot ^ base) >> size_log) == 3'd0;
    endfunction

    // Aligned and disjoint
    always @(*) begin
        assume ((base_free0 & ((3'd1 << size_free0) - 3'd1)) == 3'd0);
        assume ((base_free1 & ((3'd1 << size_free1) - 3'd1)) == 3'd0);
        assume (!in_range(base_free0, base_free1, size_free1));
        assume (!in_range(base_free1, base_free0, size_free0));
    end

    // ------------------------------------------------------------------------
    // Feeder: pool, level and root enable follow the slot
    // ------------------------------------------------------------------------
    wire                    in_pool0 = in_range(upd_slot, base0, size0);
    wire                    in_pool1 = in_range(upd_slot, base1, size1);
    wire                    upd_pool = in_pool1;
    wire                    upd_root_en = in_pool0 || in_pool1;
    wire [`STL_LEVEL_W-1:0] upd_level = in_pool0 ? {2'd0, size0} :
                                        in_pool1 ? {2'd0, size1} : upd_level_free;
    wire                    ttree_init_done;
    wire [NODE_W-1:0]       root_value;

    // The tree only moves and compares values, so two key bits with the two
    // class bits give every order of eight leaves and keep the solver fast.
    always @(*) begin
        assume (upd_value[`STL_LOAD_W-1:2] == 14'd0);
        assume (upd_level_free <= SLOT_W);
        if (!ttree_init_done) begin
            assume (!upd_valid);
        end
    end

    stl_ttree #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_ttree (
        .clk             (clk),
        .rst             (rst),
        .ttree_init_done (ttree_init_done),
        .upd_valid       (upd_valid),
        .upd_slot        (upd_slot),
        .upd_pool        (upd_pool),
        .upd_root_en     (upd_root_en),
        .upd_level       (upd_level),
        .upd_value       (upd_value),
        .root_pool       (root_pool),
        .root_value      (root_value)
    );

    // ------------------------------------------------------------------------
    // Reference leaves
    // ------------------------------------------------------------------------
    reg [TVAL_W-1:0] leaf [0:7];
    reg [1:0]        touched;
    reg [3:0]        quiet;
    integer          s;

    always @(posedge clk) begin
        if (rst) begin
            for (s = 0; s < 8; s = s + 1) begin
                leaf[s] <= IDLE_VALUE;
            end
            touched <= 2'b00;
            quiet   <= 4'd0;
        end else if (upd_valid) begin
            leaf[upd_slot] <= upd_value;
            if (upd_root_en) begin
                touched[upd_pool] <= 1'b1;
            end
            quiet <= 4'd0;
        end else if (quiet != 4'hF) begin
            quiet <= quiet + 4'd1;
        end
    end

    // Lowest {class, key, slot} of a pool range
    reg [NODE_W-1:0] expected;
    reg [2:0]        base;
    reg [1:0]        size_log;

    always @(*) begin
        base     = root_pool ? base1 : base0;
        size_log = root_pool ? size1 : size0;
        expected = {NODE_W{1'b1}};
        for (s = 0; s < 8; s = s + 1) begin
            if (in_range(s[2:0], base, size_log) &&
                {leaf[s], 9'd0, s[2:0]} < expected) begin
                expected = {leaf[s], 9'd0, s[2:0]};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && !rst && quiet >= STAGES && touched[root_pool]) begin
            root_is_argmin: assert (root_value == expected);
        end
    end

    // Witnesses: back-to-back updates whose paths meet below a root
    reg [2:0] last_slot;
    reg       last_valid;

    always @(posedge clk) begin
        last_valid <= !rst && upd_valid;
        last_slot  <= upd_slot;
    end

    always @(posedge clk) begin
        if (started && !rst) begin
            meet_below_root: cover (last_valid && upd_valid && in_pool0 && size0 == 2'd2 &&
                                    (last_slot ^ upd_slot) == 3'd1);
            meet_at_root: cover (last_valid && upd_valid && in_pool0 && size0 == 2'd2 &&
                                 (last_slot ^ upd_slot) == 3'd2);
            settled_after_pair: cover (quiet == STAGES && touched == 2'b11);
        end
    end

endmodule
