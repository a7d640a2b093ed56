// ============================================================================
// stl_tel.v : telemetry intake, source fan-out and stale sweep
// ============================================================================
`include "stl_defs.vh"

module stl_tel #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  wire                          clk,
    input  wire                          rst,

    // Telemetry stream
    input  wire                          s_tel_tvalid,
    output wire                          s_tel_tready,
    input  wire [`STL_TEL_W-1:0]         s_tel_tdata,

    // Initialization
    input  wire                          init_done,
    output wire                          tel_init_done,

    // Configuration bus and tunables
    input  wire                          cfg_valid,
    input  wire [`STL_CFG_KIND_W-1:0]    cfg_kind,
    input  wire                          cfg_copy,
    input  wire [`STL_CFG_ADDR_W-1:0]    cfg_addr,
    input  wire [`STL_CFG_DATA_W-1:0]    cfg_data,
    input  wire [4:0]                    tel_scale,
    input  wire [15:0]                   stale_rate,

    // Writes to the load banks
    output wire                          tel_wr_valid,
    input  wire                          tel_wr_ready,
    output wire                          tel_wr_kind,
    output wire [SLOT_W-1:0]             tel_wr_slot,
    output wire                          tel_wr_load_en,
    output wire [`STL_LOAD_W-1:0]        tel_wr_load,
    output wire                          tel_wr_ecn_en,
    output wire [`STL_LOAD_W-1:0]        tel_wr_ecn,
    output wire                          tel_wr_fresh,
    output wire                          tel_wr_retire,
    output wire                          tel_wr_pclear,

    // Counter pulses
    output reg                           cnt_tel_accept,
    output reg                           cnt_tel_old,
    output reg                           cnt_tel_unmapped,
    output reg                           cnt_tel_kind
);

    localparam SRC_W       = 12;
    localparam N_SRC       = (1 << SRC_W);
    localparam N_POOLS     = (1 << POOL_W);
    localparam ENTRY_W     = 1 + SLOT_W;
    localparam MAP_W       = 4 * ENTRY_W;
    localparam CFG_W       = `STL_DESC_LENS_LSB;
    localparam LAST_W      = 2 * `STL_SEQ_W;
    localparam TSLOT_W     = SLOT_W + POOL_W + 1;
    localparam FLAG_W      = 6;
    localparam FLAG_ROWS   = N_SRC >> FLAG_W;
    localparam FLAG_COLS   = 1 << FLAG_W;

    localparam [1:0] OP_RECORD = 2'd0;
    localparam [1:0] OP_SWEEP  = 2'd1;
    localparam [1:0] OP_RESET  = 2'd2;

    // Pool parameter fields
    localparam PP_ALPHA     = `STL_TPAR_ALPHA;
    localparam PP_HYST      = `STL_TPAR_HYST;
    localparam PP_LIMIT     = `STL_TPAR_LIMIT;
    localparam PP_DEPTH_ON  = `STL_TPAR_DEPTH_ON;
    localparam PP_ECN_ON    = `STL_TPAR_ECN_ON;
    localparam PP_ECN_ALPHA = `STL_TPAR_ECN_ALPHA;
    localparam PP_ECN_HYST  = `STL_TPAR_ECN_HYST;
    localparam PARAM_W      = `STL_TPAR_W;

    // A pool without an active descriptor keys on depth alone
    localparam [PARAM_W-1:0] PARAM_RESET = {{(PARAM_W-PP_DEPTH_ON-1){1'b0}}, 1'b1,
                                            {PP_DEPTH_ON{1'b0}}};

    // ========================================================================
    // Initialization sweep and time base
    // ========================================================================
    reg [SLOT_W-1:0]            init_row_reg;
    reg                         init_active_reg;
    reg                         init_done_reg;
    reg [`STL_STAMP_SHIFT-1:0]  prescale_reg;
    reg [`STL_STAMP_W-1:0]      now_reg;

    always @(posedge clk) begin
        if (rst) begin
            init_row_reg    <= {SLOT_W{1'b0}};
            init_active_reg <= 1'b1;
            init_done_reg   <= 1'b0;
            prescale_reg    <= {`STL_STAMP_SHIFT{1'b0}};
            now_reg         <= {`STL_STAMP_W{1'b0}};
        end else begin
            if (init_active_reg) begin
                init_row_reg <= init_row_reg + 1'b1;
                if (&init_row_reg) begin
                    init_active_reg <= 1'b0;
                    init_done_reg   <= 1'b1;
                end
            end
            prescale_reg <= prescale_reg + 1'b1;
            if (&prescale_reg) begin
                now_reg <= now_reg + 1'b1;
            end
        end
    end

    assign tel_init_done = init_done_reg;

    // ========================================================================
    // Configuration stage
    // ========================================================================
    reg                        c1_valid_reg;
    reg [`STL_CFG_KIND_W-1:0]  c1_kind_reg;
    reg [`STL_CFG_ADDR_W-1:0]  c1_addr_reg;
    reg [CFG_W-1:0]            c1_data_reg;
    reg                        c1_depth_on_reg;
    reg                        c1_ecn_on_reg;
    reg [3:0]                  c1_ecn_alpha_reg;
    reg [3:0]                  c1_ecn_hyst_reg;

    always @(posedge clk) begin
        if (rst) begin
            c1_valid_reg <= 1'b0;
        end else begin
            c1_valid_reg <= cfg_valid;
        end
    end

    always @(posedge clk) begin
        if (cfg_valid) begin
            c1_kind_reg      <= cfg_kind;
            c1_addr_reg      <= cfg_addr;
            c1_data_reg      <= cfg_data[CFG_W-1:0];
            c1_depth_on_reg  <= cfg_data[`STL_DESC_KEY_DEPTH];
            c1_ecn_on_reg    <= cfg_data[`STL_DESC_KEY_ECN];
            c1_ecn_alpha_reg <= cfg_data[`STL_DESC_ECN_ALPHA];
            c1_ecn_hyst_reg  <= cfg_data[`STL_DESC_ECN_HYST];
        end
    end

    wire                 c1_is_desc  = c1_valid_reg && (c1_kind_reg == `STL_CFG_DESC);
    wire                 c1_is_src   = c1_valid_reg && (c1_kind_reg == `STL_CFG_SRC);
    wire                 c1_is_tslot = c1_valid_reg && (c1_kind_reg == `STL_CFG_TSLOT);
    wire [SRC_W-1:0]     c1_src      = c1_addr_reg[SRC_W-1:0];
    wire [POOL_W-1:0]    c1_pool     = c1_addr_reg[POOL_W-1:0];
    wire [SLOT_W-1:0]    c1_slot     = c1_addr_reg[SLOT_W-1:0];

    // Source entries are {valid, slot} with the slot in the low bits
    wire [MAP_W-1:0] c1_map;
    genvar k;
    generate
        for (k = 0; k < 4; k = k + 1) begin : g_entry
            assign c1_map[k*ENTRY_W +: ENTRY_W] =
                {c1_data_reg[k*`STL_CFGR_ENTRY_W + `STL_CFGR_ENTRY_W - 1],
                 c1_data_reg[k*`STL_CFGR_ENTRY_W +: SLOT_W]};
        end
    endgenerate

    wire unused_cfg = &{1'b0, cfg_copy, cfg_data[`STL_DESC_KEY_DEPTH-1:CFG_W],
                        cfg_data[`STL_DESC_GAIN], c1_addr_reg, c1_data_reg};

    // ========================================================================
    // Pool parameters of the active descriptors
    // ========================================================================
    reg  [N_POOLS*PARAM_W-1:0] pool_params_reg;
    reg  [N_POOLS-1:0]         limit_set_reg;

    wire [`STL_STAMP_W-1:0]    c1_limit = c1_data_reg[`STL_DESC_STALE];

    always @(posedge clk) begin
        if (rst) begin
            pool_params_reg <= {N_POOLS{PARAM_RESET}};
            limit_set_reg   <= {N_POOLS{1'b0}};
        end else if (c1_is_desc) begin
            pool_params_reg[c1_pool*PARAM_W + PP_ALPHA +: 4]            <= c1_data_reg[`STL_DESC_ALPHA];
            pool_params_reg[c1_pool*PARAM_W + PP_HYST +: 4]             <= c1_data_reg[`STL_DESC_HYST];
            pool_params_reg[c1_pool*PARAM_W + PP_LIMIT +: `STL_STAMP_W] <= c1_limit;
            pool_params_reg[c1_pool*PARAM_W + PP_DEPTH_ON]              <= c1_depth_on_reg;
            pool_params_reg[c1_pool*PARAM_W + PP_ECN_ON]                <= c1_ecn_on_reg;
            pool_params_reg[c1_pool*PARAM_W + PP_ECN_ALPHA +: 4]        <= c1_ecn_alpha_reg;
            pool_params_reg[c1_pool*PARAM_W + PP_ECN_HYST +: 4]         <= c1_ecn_hyst_reg;
            limit_set_reg[c1_pool] <= (c1_limit != {`STL_STAMP_W{1'b0}});
        end
    end

    // ========================================================================
    // Record intake
    // ========================================================================
    reg                      r1_valid_reg;
    reg  [SRC_W-1:0]         r1_src_reg;
    reg  [1:0]               r1_kind_reg;
    reg  [`STL_SEQ_W-1:0]    r1_seq_reg;
    reg  [31:0]              r1_depth_reg;

    reg                      r2_valid_reg;
    reg  [SRC_W-1:0]         r2_src_reg;
    reg  [1:0]               r2_kind_reg;
    reg  [`STL_SEQ_W-1:0]    r2_seq_reg;
    reg  [`STL_LOAD_W-1:0]   r2_sample_reg;

    reg                      r3_valid_reg;
    reg  [SRC_W-1:0]         r3_src_reg;
    reg  [1:0]               r3_kind_reg;
    reg  [`STL_SEQ_W-1:0]    r3_seq_reg;
    reg  [`STL_LOAD_W-1:0]   r3_sample_reg;
    reg  [MAP_W-1:0]         r3_map_reg;
    reg  [LAST_W-1:0]        r3_last_reg;
    reg                      r3_seq_valid_reg;
    reg                      r3_written_reg;

    reg  [FLAG_ROWS-1:0]     r2_row_reg;
    reg  [FLAG_COLS-1:0]     r2_col_reg;

    reg  [N_SRC-1:0]         src_written_reg;
    reg  [N_SRC-1:0]         depth_valid_reg;
    reg  [N_SRC-1:0]         ecn_valid_reg;

    wire [MAP_W-1:0]         map_data;
    wire [LAST_W-1:0]        last_data;

    reg  [1:0]               accept_gap_reg;
    wire                     intake_hold;

    // One record every four clocks at most. Each record then owns four
    // issue clocks and its writes leave at a fixed distance from acceptance,
    // which the load unit needs to order pending clears against increments.
    assign s_tel_tready = !rst && init_done && init_done_reg &&
                          (&accept_gap_reg) && !intake_hold;

    wire                     rec_accept = s_tel_tvalid && s_tel_tready;

    // Stage 1: depth scaling. An ECN record takes its rate as it comes.
    wire [31:0]              r1_scaled = r1_depth_reg >> tel_scale;
    wire [`STL_LOAD_W-1:0]   r1_sample = (|r1_scaled[31:`STL_LOAD_W]) ? {`STL_LOAD_W{1'b1}} :
                                                                         r1_scaled[`STL_LOAD_W-1:0];
    wire                     r1_ecn    = (r1_kind_reg == `STL_KIND_ECN);

    // Stage 3: kind, mapping and serial-number check against its own kind.
    // Kinds 2 and 3 are dropped ahead of every other check.
    wire                     r3_ecn     = r3_kind_reg[0];
    wire                     r3_known   = r3_valid_reg && !r3_kind_reg[1];
    wire                     r3_unknown = r3_valid_reg && r3_kind_reg[1];
    wire [`STL_SEQ_W-1:0]    r3_last    = r3_ecn ? r3_last_reg[`STL_SEQ_W +: `STL_SEQ_W] :
                                                   r3_last_reg[0 +: `STL_SEQ_W];
    wire [`STL_SEQ_W-1:0]    r3_delta   = r3_seq_reg - r3_last;
    wire                     r3_newer   = (r3_delta != {`STL_SEQ_W{1'b0}}) && !r3_delta[`STL_SEQ_W-1];
    wire                     r3_mapped  = r3_written_reg &&
                                          (r3_map_reg[0*ENTRY_W + SLOT_W] || r3_map_reg[1*ENTRY_W + SLOT_W] ||
                                           r3_map_reg[2*ENTRY_W + SLOT_W] || r3_map_reg[3*ENTRY_W + SLOT_W]);
    wire                     r3_take    = r3_known && r3_mapped && (!r3_seq_valid_reg || r3_newer);
    wire                     r3_old     = r3_known && r3_mapped && r3_seq_valid_reg && !r3_newer;
    wire                     r3_drop    = r3_known && !r3_mapped;

    // The last sequence numbers of both kinds share one word, so a take
    // writes the other kind's number back as it was read
    wire [LAST_W-1:0]        r3_last_next = r3_ecn ? {r3_seq_reg, r3_last_reg[0 +: `STL_SEQ_W]} :
                                                     {r3_last_reg[`STL_SEQ_W +: `STL_SEQ_W], r3_seq_reg};

    // ========================================================================
    // Source flags
    // ========================================================================
    // The flags of 4,096 sources are written one clock after the record or
    // the mapping, from decoded row and column strobes, so no net loads
    // every flag. A read applies the writes still on their way, oldest
    // first. A mapping written in the same clock as an accepted record
    // starts the source over, so the configuration wins.
    reg  [FLAG_ROWS-1:0]     take_depth_row_reg;
    reg  [FLAG_ROWS-1:0]     take_ecn_row_reg;
    reg  [FLAG_COLS-1:0]     take_col_reg;
    reg  [FLAG_ROWS-1:0]     cfg_row_reg;
    reg  [FLAG_COLS-1:0]     cfg_col_reg;
    reg                      take_pending_reg;
    reg  [SRC_W-1:0]         take_src_reg;
    reg                      take_ecn_reg;
    reg                      cfg_pending_reg;
    reg  [SRC_W-1:0]         cfg_src_reg;

    function [FLAG_ROWS-1:0] row_strobe;
        input [SRC_W-FLAG_W-1:0] row_number;
        begin
            row_strobe = {{(FLAG_ROWS-1){1'b0}}, 1'b1} << row_number;
        end
    endfunction

    function [FLAG_COLS-1:0] col_strobe;
        input [FLAG_W-1:0] col_number;
        begin
            col_strobe = {{(FLAG_COLS-1){1'b0}}, 1'b1} << col_number;
        end
    endfunction

    wire [FLAG_ROWS-1:0] r3_row = row_strobe(r3_src_reg[SRC_W-1:FLAG_W]);

    always @(posedge clk) begin
        if (rst) begin
            take_depth_row_reg <= {FLAG_ROWS{1'b0}};
            take_ecn_row_reg   <= {FLAG_ROWS{1'b0}};
            cfg_row_reg        <= {FLAG_ROWS{1'b0}};
            take_pending_reg   <= 1'b0;
            cfg_pending_reg    <= 1'b0;
        end else begin
            take_depth_row_reg <= (r3_take && !r3_ecn) ? r3_row : {FLAG_ROWS{1'b0}};
            take_ecn_row_reg   <= (r3_take && r3_ecn) ? r3_row : {FLAG_ROWS{1'b0}};
            cfg_row_reg        <= c1_is_src ? row_strobe(c1_src[SRC_W-1:FLAG_W]) : {FLAG_ROWS{1'b0}};
            take_pending_reg   <= r3_take;
            cfg_pending_reg    <= c1_is_src;
        end
        take_col_reg <= col_strobe(r3_src_reg[FLAG_W-1:0]);
        cfg_col_reg  <= col_strobe(c1_src[FLAG_W-1:0]);
        take_src_reg <= r3_src_reg;
        take_ecn_reg <= r3_ecn;
        cfg_src_reg  <= c1_src;
    end

    wire [N_SRC-1:0] depth_set;
    wire [N_SRC-1:0] ecn_set;
    wire [N_SRC-1:0] flag_clear;

    genvar row;
    generate
        for (row = 0; row < FLAG_ROWS; row = row + 1) begin : g_flag_row
            assign depth_set[row * FLAG_COLS +: FLAG_COLS]  = take_depth_row_reg[row] ? take_col_reg :
                                                                                        {FLAG_COLS{1'b0}};
            assign ecn_set[row * FLAG_COLS +: FLAG_COLS]    = take_ecn_row_reg[row] ? take_col_reg :
                                                                                      {FLAG_COLS{1'b0}};
            assign flag_clear[row * FLAG_COLS +: FLAG_COLS] = cfg_row_reg[row] ? cfg_col_reg :
                                                                                 {FLAG_COLS{1'b0}};
        end
    endgenerate

    // A mapping change clears the valid bits of both kinds
    always @(posedge clk) begin
        if (rst) begin
            depth_valid_reg <= {N_SRC{1'b0}};
            ecn_valid_reg   <= {N_SRC{1'b0}};
            src_written_reg <= {N_SRC{1'b0}};
        end else begin
            depth_valid_reg <= (depth_valid_reg | depth_set) & ~flag_clear;
            ecn_valid_reg   <= (ecn_valid_reg | ecn_set) & ~flag_clear;
            src_written_reg <= src_written_reg | flag_clear;
        end
    end

    // Flag read of the record in stage 2
    reg  [FLAG_COLS-1:0]     depth_col_bits;
    reg  [FLAG_COLS-1:0]     ecn_col_bits;
    reg  [FLAG_COLS-1:0]     written_col_bits;
    integer f;

    always @(*) begin
        depth_col_bits   = {FLAG_COLS{1'b0}};
        ecn_col_bits     = {FLAG_COLS{1'b0}};
        written_col_bits = {FLAG_COLS{1'b0}};
        for (f = 0; f < FLAG_ROWS; f = f + 1) begin
            if (r2_row_reg[f]) begin
                depth_col_bits   = depth_col_bits | depth_valid_reg[f * FLAG_COLS +: FLAG_COLS];
                ecn_col_bits     = ecn_col_bits | ecn_valid_reg[f * FLAG_COLS +: FLAG_COLS];
                written_col_bits = written_col_bits | src_written_reg[f * FLAG_COLS +: FLAG_COLS];
            end
        end
    end

    wire r2_ecn            = r2_kind_reg[0];
    wire r2_seq_stored     = r2_ecn ? |(ecn_col_bits & r2_col_reg) : |(depth_col_bits & r2_col_reg);
    wire r2_written_stored = |(written_col_bits & r2_col_reg);

    wire r2_take_pending = take_pending_reg && (take_src_reg == r2_src_reg) && (take_ecn_reg == r2_ecn);
    wire r2_cfg_pending  = cfg_pending_reg && (cfg_src_reg == r2_src_reg);
    wire r2_take_now     = r3_take && (r3_src_reg == r2_src_reg) && (r3_ecn == r2_ecn);
    wire r2_cfg_now      = c1_is_src && (c1_src == r2_src_reg);

    wire r2_seq_valid = (((r2_seq_stored || r2_take_pending) && !r2_cfg_pending) || r2_take_now) && !r2_cfg_now;
    wire r2_written   = r2_written_stored || r2_cfg_pending || r2_cfg_now;

    stl_ram_1r1w #(
        .WIDTH  (MAP_W),
        .ADDR_W (SRC_W)
    ) u_map (
        .clk     (clk),
        .wr_en   (c1_is_src),
        .wr_addr (c1_src),
        .wr_data (c1_map),
        .rd_en   (r1_valid_reg),
        .rd_addr (r1_src_reg),
        .rd_data (map_data)
    );

    // Last sequence numbers {ECN, depth}
    stl_ram_1r1w #(
        .WIDTH  (LAST_W),
        .ADDR_W (SRC_W)
    ) u_seq (
        .clk     (clk),
        .wr_en   (r3_take),
        .wr_addr (r3_src_reg),
        .wr_data (r3_last_next),
        .rd_en   (r1_valid_reg),
        .rd_addr (r1_src_reg),
        .rd_data (last_data)
    );

    always @(posedge clk) begin
        if (rst) begin
            accept_gap_reg   <= 2'd3;
            r1_valid_reg     <= 1'b0;
            r2_valid_reg     <= 1'b0;
            r3_valid_reg     <= 1'b0;
            cnt_tel_accept   <= 1'b0;
            cnt_tel_old      <= 1'b0;
            cnt_tel_unmapped <= 1'b0;
            cnt_tel_kind     <= 1'b0;
        end else begin
            if (rec_accept) begin
                accept_gap_reg <= 2'd0;
            end else if (!(&accept_gap_reg)) begin
                accept_gap_reg <= accept_gap_reg + 1'b1;
            end
            r1_valid_reg     <= rec_accept;
            r2_valid_reg     <= r1_valid_reg;
            r3_valid_reg     <= r2_valid_reg;
            cnt_tel_accept   <= r3_take;
            cnt_tel_old      <= r3_old;
            cnt_tel_unmapped <= r3_drop;
            cnt_tel_kind     <= r3_unknown;
        end
    end

    always @(posedge clk) begin
        if (rec_accept) begin
            r1_src_reg   <= s_tel_tdata[`STL_TEL_SRC];
            r1_kind_reg  <= s_tel_tdata[`STL_TEL_KIND];
            r1_seq_reg   <= s_tel_tdata[`STL_TEL_SEQ];
            r1_depth_reg <= s_tel_tdata[`STL_TEL_DEPTH];
        end

        if (r1_valid_reg) begin
            r2_row_reg    <= row_strobe(r1_src_reg[SRC_W-1:FLAG_W]);
            r2_col_reg    <= col_strobe(r1_src_reg[FLAG_W-1:0]);
            r2_src_reg    <= r1_src_reg;
            r2_kind_reg   <= r1_kind_reg;
            r2_seq_reg    <= r1_seq_reg;
            r2_sample_reg <= r1_ecn ? r1_depth_reg[`STL_LOAD_W-1:0] : r1_sample;
        end

        // The record ahead may have taken the same source in this clock
        if (r2_valid_reg) begin
            r3_src_reg       <= r2_src_reg;
            r3_kind_reg      <= r2_kind_reg;
            r3_seq_reg       <= r2_seq_reg;
            r3_sample_reg    <= r2_sample_reg;
            r3_map_reg       <= (c1_is_src && (c1_src == r2_src_reg)) ? c1_map : map_data;
            r3_last_reg      <= (r3_take && (r3_src_reg == r2_src_reg)) ? r3_last_next : last_data;
            r3_seq_valid_reg <= r2_seq_valid;
            r3_written_reg   <= r2_written;
        end
    end

    // ========================================================================
    // Fan-out of accepted records
    // ========================================================================
    reg                    fan_valid_reg;
    reg  [MAP_W-1:0]       fan_map_reg;
    reg  [`STL_LOAD_W-1:0] fan_sample_reg;
    reg                    fan_ecn_reg;
    reg  [3:0]             fan_done_reg;

    wire [3:0]             rec_entry_valid = {fan_map_reg[3*ENTRY_W + SLOT_W], fan_map_reg[2*ENTRY_W + SLOT_W],
                                              fan_map_reg[1*ENTRY_W + SLOT_W], fan_map_reg[0*ENTRY_W + SLOT_W]};
    wire [3:0]             rec_left   = rec_entry_valid & ~fan_done_reg;
    wire [1:0]             rec_entry  = rec_left[0] ? 2'd0 : rec_left[1] ? 2'd1 :
                                        rec_left[2] ? 2'd2 : 2'd3;
    wire [3:0]             rec_pick   = 4'b0001 << rec_entry;
    wire [SLOT_W-1:0]      rec_slot   = fan_map_reg[rec_entry*ENTRY_W +: SLOT_W];
    wire                   rec_last   = ((rec_left & ~rec_pick) == 4'd0);

    // Mapped entries issue in consecutive clocks from the one after stage 3
    wire                   rec_grant  = fan_valid_reg && (rec_left != 4'd0);

    always @(posedge clk) begin
        if (rst) begin
            fan_valid_reg <= 1'b0;
            fan_done_reg  <= 4'd0;
        end else if (r3_take) begin
            fan_valid_reg <= 1'b1;
            fan_done_reg  <= 4'd0;
        end else if (rec_grant) begin
            fan_valid_reg <= !rec_last;
            fan_done_reg  <= fan_done_reg | rec_pick;
        end
    end

    always @(posedge clk) begin
        if (r3_take) begin
            fan_map_reg    <= r3_map_reg;
            fan_sample_reg <= r3_sample_reg;
            fan_ecn_reg    <= r3_ecn;
        end
    end

    wire unused_tel = &{1'b0, s_tel_tdata[15:14]};

    // ========================================================================
    // Slot resets from configuration
    // ========================================================================
    wire                 tslot_valid;
    wire                 tslot_grant;
    wire                 tslot_space;
    wire [TSLOT_W-1:0]   tslot_data;
    wire [2:0]           tslot_count;

    stl_fifo #(
        .WIDTH   (TSLOT_W),
        .DEPTH_W (2)
    ) u_tslots (
        .clk     (clk),
        .rst     (rst),
        .s_valid (c1_is_tslot),
        .s_ready (tslot_space),
        .s_data  ({c1_data_reg[`STL_CFGT_ASSIGNED], c1_data_reg[POOL_W-1:0], c1_slot}),
        .m_valid (tslot_valid),
        .m_ready (tslot_grant),
        .m_data  (tslot_data),
        .count   (tslot_count)
    );

    wire [SLOT_W-1:0]    tslot_slot     = tslot_data[SLOT_W-1:0];
    wire [POOL_W-1:0]    tslot_pool     = tslot_data[SLOT_W +: POOL_W];
    wire                 tslot_assigned = tslot_data[TSLOT_W-1];
    wire                 unused_tslot   = &{1'b0, tslot_space, tslot_count};

    // ========================================================================
    // Stale sweep timer
    // ========================================================================
    reg  [15:0]          sweep_timer_reg;
    reg  [SLOT_W-1:0]    sweep_slot_reg;
    reg                  sweep_yield_reg;
    wire                 sweep_req = (stale_rate != 16'd0) && (|limit_set_reg) &&
                                     (sweep_timer_reg >= stale_rate);

    // ========================================================================
    // Issue to the slot pipeline
    // ========================================================================
    wire                 hold_valid;
    wire [SLOT_W-1:0]    hold_slot;
    wire                 credit_ok;

    // Record entries never wait. A slot reset or sweep step takes a clock
    // with no entry in it or in the next one, so no entry ever meets the
    // one-clock read hazard of the slot pipeline. Stage 3 blocks whether or
    // not its record is taken, to keep the check off the sequence compare.
    wire lane_free = !rec_grant && !r3_valid_reg;

    assign tslot_grant = tslot_valid && lane_free && credit_ok;

    wire sweep_grant = sweep_req && lane_free && !tslot_valid && credit_ok &&
                       !(hold_valid && (hold_slot == sweep_slot_reg));

    // A waiting reset, including one still on its way from the bus, closes
    // the intake so it follows the records accepted before it. A waiting
    // sweep step does the same, but lets one record in after each step.
    wire cfg_tslot = cfg_valid && (cfg_kind == `STL_CFG_TSLOT);

    assign intake_hold = cfg_tslot || c1_is_tslot || tslot_valid ||
                         (sweep_req && !sweep_yield_reg);

    always @(posedge clk) begin
        if (rst) begin
            sweep_timer_reg <= 16'd0;
            sweep_slot_reg  <= {SLOT_W{1'b0}};
            sweep_yield_reg <= 1'b0;
        end else begin
            if (sweep_grant) begin
                sweep_timer_reg <= 16'd1;
                sweep_slot_reg  <= sweep_slot_reg + 1'b1;
            end else if (sweep_timer_reg != 16'hFFFF) begin
                sweep_timer_reg <= sweep_timer_reg + 1'b1;
            end

            if (sweep_grant) begin
                sweep_yield_reg <= 1'b1;
            end else if (rec_accept) begin
                sweep_yield_reg <= 1'b0;
            end
        end
    end

    wire                 op_valid = rec_grant || tslot_grant || sweep_grant;
    wire [1:0]           op_kind  = rec_grant ? OP_RECORD : tslot_grant ? OP_RESET : OP_SWEEP;
    wire [SLOT_W-1:0]    op_slot  = rec_grant ? rec_slot : tslot_grant ? tslot_slot : sweep_slot_reg;

    stl_tel_slot #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_slot (
        .clk            (clk),
        .rst            (rst),
        .init_active    (init_active_reg),
        .init_row       (init_row_reg),
        .op_valid       (op_valid),
        .op_kind        (op_kind),
        .op_slot        (op_slot),
        .op_sample      (fan_sample_reg),
        .op_ecn         (fan_ecn_reg),
        .op_pool        (tslot_pool),
        .op_assigned    (tslot_assigned),
        .now_units      (now_reg),
        .hold_valid     (hold_valid),
        .hold_slot      (hold_slot),
        .credit_ok      (credit_ok),
        .pool_params    (pool_params_reg),
        .tel_wr_valid   (tel_wr_valid),
        .tel_wr_ready   (tel_wr_ready),
        .tel_wr_kind    (tel_wr_kind),
        .tel_wr_slot    (tel_wr_slot),
        .tel_wr_load_en (tel_wr_load_en),
        .tel_wr_load    (tel_wr_load),
        .tel_wr_ecn_en  (tel_wr_ecn_en),
        .tel_wr_ecn     (tel_wr_ecn),
        .tel_wr_fresh   (tel_wr_fresh),
        .tel_wr_retire  (tel_wr_retire),
        .tel_wr_pclear  (tel_wr_pclear)
    );

endmodule
