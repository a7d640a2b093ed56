// ============================================================================
// stl_csr_axil.v : AXI4-Lite slave, registers and command queue
// ============================================================================
`include "stl_defs.vh"

module stl_csr_axil #(
    parameter HAS_TREE   = 1,
    parameter HAS_WEIGHT = 1,
    parameter HAS_ECC    = 1,
    parameter HAS_FTAB   = 1,
    parameter SLOT_W     = 12,
    parameter POOL_W     = 8,
    parameter BKT_W      = 13
) (
    input  wire                         clk,
    input  wire                         rst,

    // AXI4-Lite slave
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [`STL_AXIL_ADDR_W-1:0]  s_axil_awaddr,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    input  wire [31:0]                  s_axil_wdata,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    output wire [1:0]                   s_axil_bresp,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    input  wire [`STL_AXIL_ADDR_W-1:0]  s_axil_araddr,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire [31:0]                  s_axil_rdata,
    output wire [1:0]                   s_axil_rresp,

    input  wire                         init_done,

    // Command queue head and completion
    output wire                         cmd_valid,
    output wire [63:0]                  cmd_data,
    input  wire                         cmd_pop,
    input  wire                         engine_busy,
    input  wire                         done_valid,
    input  wire                         err_valid,
    input  wire [7:0]                   err_code,
    input  wire [63:0]                  err_command,

    // Tunables
    output reg  [31:0]                  tick_period,
    output reg  [`STL_TICK_W-1:0]       idle_timeout,
    output reg  [`STL_TICK_W-1:0]       close_timeout,
    output reg  [15:0]                  scan_interval,
    output reg  [4:0]                   tel_scale,
    output reg  [3:0]                   pend_shift,
    output reg  [3:0]                   tree_pend_shift,
    output reg  [15:0]                  stale_rate,
    output reg  [`STL_EVENT_MASK_W-1:0] event_mask,
    output reg  [31:0]                  flowlet_tick_period,
    output reg                          flowlet_restart,
    output reg  [15:0]                  scan_force,
    output reg  [31:0]                  ramp_period,
    output reg                          ramp_restart,

    // Error injection
    output reg                          ecc_inject_arm,
    output reg  [6:0]                   ecc_inject_bit_a,
    output reg  [6:0]                   ecc_inject_bit_b,
    output reg                          ecc_inject_double,
    input  wire                         ecc_inject_done,

    // Status and counters
    input  wire [`STL_TICK_W-1:0]       tick,
    input  wire [`STL_FTICK_W-1:0]      ftick,
    input  wire [31:0]                  scan_passes,
    input  wire [`STL_GCNT*`STL_CNT_W-1:0] gcnt_flat,
    output reg                          cnt_rd_valid,
    output reg  [3:0]                   cnt_rd_group,
    output reg  [11:0]                  cnt_rd_index,
    input  wire                         cnt_rd_done,
    input  wire [`STL_CNT_W-1:0]        cnt_rd_data,
    input  wire                         snap_done,
    input  wire [`STL_CNT_W-1:0]        tel_kind_count,

    // Connection window
    input  wire [15:0]                  ramp_time,
    output reg                          win_rd_valid,
    output reg  [SLOT_W-1:0]            win_rd_slot,
    input  wire                         win_rd_done,
    input  wire [`STL_CONN_CNT_W-1:0]   win_count,
    input  wire [`STL_CONN_LIM_W-1:0]   win_limit0,
    input  wire [`STL_CONN_LIM_W-1:0]   win_limit1,
    input  wire [`STL_CONN_STAGE_W-1:0] win_stage,
    input  wire                         win_ramping,
    input  wire                         win_armed,
    input  wire [2:0]                   win_ramp,
    input  wire                         win_full0,
    input  wire                         win_full1,

    // State sync
    output reg                          role_wr_valid,
    output reg  [1:0]                   role_wr_data,
    output reg                          walk_req,
    output reg  [15:0]                  sync_hb,
    output reg  [15:0]                  sync_status_period,
    output reg  [15:0]                  sync_timeout,
    output reg  [15:0]                  walk_intvl,
    input  wire [31:0]                  sync_status,
    input  wire [31:0]                  sync_seq,
    input  wire [31:0]                  sync_peer,
    input  wire [`STL_SCNT*32-1:0]      scnt_flat
);

    // The flowlet tick, the forced scan slot, the connection limits and the
    // sync timers need the flow table
    localparam HAS_FLOWLET = (HAS_FTAB != 0) ? 1'b1 : 1'b0;
    localparam HAS_CONN    = (HAS_FTAB != 0) ? 1'b1 : 1'b0;
    localparam HAS_SYNC    = (HAS_FTAB != 0) ? 1'b1 : 1'b0;

    localparam [1:0] RESP_OKAY   = 2'b00;
    localparam [1:0] RESP_SLVERR = 2'b10;

    localparam [11:0] GCNT_BASE  = `STL_REG_GCNT_BASE;
    localparam [5:0]  GCNT_BLOCK = GCNT_BASE[11:6];
    localparam [11:0] SCNT_BASE  = `STL_REG_SCNT_BASE;
    localparam [5:0]  SCNT_BLOCK = SCNT_BASE[11:6];

    localparam [31:0] SLOT_W_32 = SLOT_W;
    localparam [31:0] BKT_W_32  = BKT_W;
    localparam [31:0] POOL_W_32 = POOL_W;
    localparam [31:0] BUILD_VALUE = {4'd0, POOL_W_32[3:0], 4'd0, BKT_W_32[3:0], 4'd0, SLOT_W_32[3:0], 4'd0,
                                     (HAS_FTAB != 0), (HAS_ECC != 0),
                                     (HAS_WEIGHT != 0), (HAS_TREE != 0)};

    // ------------------------------------------------------------------------
    // Write channel
    // ------------------------------------------------------------------------
    reg  [31:0] cmd_lo_reg;
    reg  [31:0] cmd_hi_reg;
    wire        queue_ready;
    wire [4:0]  queue_level;

    reg         aw_full_reg;
    reg  [11:0] aw_addr_reg;
    reg         w_full_reg;
    reg  [31:0] w_data_reg;
    reg         bvalid_reg;
    reg  [1:0]  bresp_reg;

    wire        write_go = aw_full_reg && w_full_reg && !bvalid_reg;

    // Bits 1:0 of an address are ignored
    wire        unused_low_bits = &{1'b0, s_axil_awaddr[1:0], s_axil_araddr[1:0]};
    wire [11:0] write_addr = aw_addr_reg;

    assign s_axil_awready = !rst && !aw_full_reg;
    assign s_axil_wready  = !rst && !w_full_reg;
    assign s_axil_bvalid  = !rst && bvalid_reg;
    assign s_axil_bresp   = bresp_reg;

    always @(posedge clk) begin
        if (rst) begin
            aw_full_reg <= 1'b0;
            w_full_reg  <= 1'b0;
            bvalid_reg  <= 1'b0;
            bresp_reg   <= RESP_OKAY;
        end else begin
            if (s_axil_awvalid && s_axil_awready) begin
                aw_full_reg <= 1'b1;
                aw_addr_reg <= {s_axil_awaddr[`STL_AXIL_ADDR_W-1:2], 2'b00};
            end else if (write_go) begin
                aw_full_reg <= 1'b0;
            end

            if (s_axil_wvalid && s_axil_wready) begin
                w_full_reg <= 1'b1;
                w_data_reg <= s_axil_wdata;
            end else if (write_go) begin
                w_full_reg <= 1'b0;
            end

            if (write_go) begin
                bvalid_reg <= 1'b1;
                bresp_reg  <= (write_addr == `STL_REG_CMD_HI) && !queue_ready ? RESP_SLVERR : RESP_OKAY;
            end else if (s_axil_bready) begin
                bvalid_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Command queue
    // ------------------------------------------------------------------------
    wire        queue_push = write_go && (write_addr == `STL_REG_CMD_HI);

    stl_fifo #(
        .WIDTH   (64),
        .DEPTH_W (4)
    ) u_queue (
        .clk     (clk),
        .rst     (rst),
        .s_valid (queue_push),
        .s_ready (queue_ready),
        .s_data  ({w_data_reg, cmd_lo_reg}),
        .m_valid (cmd_valid),
        .m_ready (cmd_pop),
        .m_data  (cmd_data),
        .count   (queue_level)
    );

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    reg  [15:0] cnt_select_reg;
    reg  [11:0] conn_select_reg;

    always @(posedge clk) begin
        if (rst) begin
            cmd_lo_reg          <= 32'd0;
            cmd_hi_reg          <= 32'd0;
            tick_period         <= `STL_RST_TICK_PERIOD;
            idle_timeout        <= `STL_RST_IDLE_TMO;
            close_timeout       <= `STL_RST_CLOSE_TMO;
            scan_interval       <= `STL_RST_SCAN_INTVL;
            tel_scale           <= `STL_RST_TEL_SCALE;
            pend_shift          <= `STL_RST_PEND_SHIFT;
            tree_pend_shift     <= `STL_RST_TPEND_SHIFT;
            stale_rate          <= `STL_RST_STALE_RATE;
            event_mask          <= `STL_RST_EVENT_MASK;
            flowlet_tick_period <= `STL_RST_FLOWLET_TICK_PERIOD;
            flowlet_restart     <= 1'b0;
            scan_force          <= `STL_RST_SCAN_FORCE;
            ramp_period         <= `STL_RST_RAMP_PERIOD;
            ramp_restart        <= 1'b0;
            conn_select_reg     <= 12'd0;
            ecc_inject_arm      <= 1'b0;
            ecc_inject_bit_a    <= 7'd0;
            ecc_inject_bit_b    <= 7'd0;
            ecc_inject_double   <= 1'b0;
            cnt_select_reg      <= 16'd0;
            role_wr_valid       <= 1'b0;
            role_wr_data        <= `STL_ROLE_ALONE;
            walk_req            <= 1'b0;
            sync_hb             <= HAS_SYNC ? `STL_RST_SYNC_HB : 16'd0;
            sync_status_period  <= HAS_SYNC ? `STL_RST_SYNC_STATUS_PERIOD : 16'd0;
            sync_timeout        <= HAS_SYNC ? `STL_RST_SYNC_TIMEOUT : 16'd0;
            walk_intvl          <= HAS_SYNC ? `STL_RST_WALK_INTVL : 16'd0;
        end else begin
            flowlet_restart <= HAS_FLOWLET && write_go && (write_addr == `STL_REG_FLOWLET_TICK_PERIOD);
            ramp_restart    <= HAS_CONN && write_go && (write_addr == `STL_REG_RAMP_PERIOD);

            // A role write is only passed on, because the sync unit owns the
            // role and may refuse it. Both strobes rise with bvalid.
            role_wr_valid   <= write_go && (write_addr == `STL_REG_SYNC_ROLE);
            walk_req        <= write_go && (write_addr == `STL_REG_SYNC_CTRL) && w_data_reg[0];

            if (ecc_inject_done) begin
                ecc_inject_arm <= 1'b0;
            end
            if (write_go) begin
                case (write_addr)
                    `STL_REG_CMD_LO:      cmd_lo_reg      <= w_data_reg;
                    `STL_REG_CMD_HI:      cmd_hi_reg      <= w_data_reg;
                    `STL_REG_TICK_PERIOD: tick_period     <= w_data_reg;
                    `STL_REG_IDLE_TMO:    idle_timeout    <= w_data_reg[7:0];
                    `STL_REG_CLOSE_TMO:   close_timeout   <= w_data_reg[7:0];
                    `STL_REG_SCAN_INTVL:  scan_interval   <= w_data_reg[15:0];
                    `STL_REG_TEL_SCALE:   tel_scale       <= w_data_reg[4:0];
                    `STL_REG_PEND_SHIFT:  pend_shift      <= w_data_reg[3:0];
                    `STL_REG_TPEND_SHIFT: tree_pend_shift <= w_data_reg[3:0];
                    `STL_REG_STALE_RATE:  stale_rate      <= w_data_reg[15:0];
                    `STL_REG_EVENT_MASK:  event_mask      <= w_data_reg[`STL_EVENT_MASK_W-1:0];
                    `STL_REG_CNT_SELECT:  cnt_select_reg  <= w_data_reg[15:0];
                    `STL_REG_FLOWLET_TICK_PERIOD: begin
                        if (HAS_FLOWLET) begin
                            flowlet_tick_period <= w_data_reg;
                        end
                    end
                    `STL_REG_SCAN_FORCE: begin
                        if (HAS_FLOWLET) begin
                            scan_force <= w_data_reg[15:0];
                        end
                    end
                    `STL_REG_RAMP_PERIOD: begin
                        if (HAS_CONN) begin
                            ramp_period <= w_data_reg;
                        end
                    end
                    `STL_REG_CONN_SELECT: begin
                        if (HAS_CONN) begin
                            conn_select_reg <= w_data_reg[11:0];
                        end
                    end
                    `STL_REG_SYNC_ROLE:   role_wr_data    <= w_data_reg[1:0];
                    `STL_REG_SYNC_HB: begin
                        if (HAS_SYNC) begin
                            sync_hb <= w_data_reg[15:0];
                        end
                    end
                    `STL_REG_SYNC_STATUS_PERIOD: begin
                        if (HAS_SYNC) begin
                            sync_status_period <= w_data_reg[15:0];
                        end
                    end
                    `STL_REG_SYNC_TIMEOUT: begin
                        if (HAS_SYNC) begin
                            sync_timeout <= w_data_reg[15:0];
                        end
                    end
                    `STL_REG_WALK_INTVL: begin
                        if (HAS_SYNC) begin
                            walk_intvl <= w_data_reg[15:0];
                        end
                    end
                    `STL_REG_ECC_INJECT: begin
                        ecc_inject_arm    <= w_data_reg[0];
                        ecc_inject_bit_a  <= w_data_reg[14:8];
                        ecc_inject_bit_b  <= w_data_reg[22:16];
                        ecc_inject_double <= w_data_reg[24];
                    end
                    default: begin
                    end
                endcase
            end
        end
    end

    // ------------------------------------------------------------------------
    // Command results
    // ------------------------------------------------------------------------
    reg         err_recorded_reg;
    reg  [7:0]  err_code_reg;
    reg  [3:0]  err_opcode_reg;
    reg  [63:0] err_command_reg;
    reg  [31:0] err_count_reg;
    reg  [31:0] done_count_reg;
    reg  [31:0] snap_count_reg;

    wire        err_clear = write_go && (write_addr == `STL_REG_ERR_CLEAR);

    always @(posedge clk) begin
        if (rst) begin
            err_recorded_reg <= 1'b0;
            err_code_reg     <= 8'd0;
            err_opcode_reg   <= 4'd0;
            err_command_reg  <= 64'd0;
            err_count_reg    <= 32'd0;
            done_count_reg   <= 32'd0;
            snap_count_reg   <= 32'd0;
        end else begin
            if (err_clear) begin
                err_recorded_reg <= 1'b0;
                err_code_reg     <= 8'd0;
                err_opcode_reg   <= 4'd0;
                err_command_reg  <= 64'd0;
                err_count_reg    <= 32'd0;
            end
            if (err_valid) begin
                if (!err_recorded_reg || err_clear) begin
                    err_recorded_reg <= 1'b1;
                    err_code_reg     <= err_code;
                    err_opcode_reg   <= err_command[`STL_CMD_OP];
                    err_command_reg  <= err_command;
                end
                if (err_clear) begin
                    err_count_reg <= 32'd1;
                end else if (err_count_reg != 32'hFFFF_FFFF) begin
                    err_count_reg <= err_count_reg + 1'b1;
                end
            end
            if (done_valid) begin
                done_count_reg <= done_count_reg + 1'b1;
            end
            if (snap_done) begin
                snap_count_reg <= snap_count_reg + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Read channel
    // ------------------------------------------------------------------------
    reg         ar_full_reg;
    reg  [11:0] ar_addr_reg;
    reg         cnt_wait_reg;
    reg         conn_wait_reg;
    reg         rvalid_reg;
    reg  [31:0] rdata_reg;
    reg  [31:0] read_value;
    reg  [31:0] conn_value;

    wire        read_go     = ar_full_reg && !rvalid_reg && !cnt_wait_reg && !conn_wait_reg;
    wire        read_cnt    = (ar_addr_reg == `STL_REG_CNT_DATA);
    wire        read_conn   = HAS_CONN && ((ar_addr_reg == `STL_REG_CONN_COUNT) ||
                                           (ar_addr_reg == `STL_REG_CONN_LIMIT) ||
                                           (ar_addr_reg == `STL_REG_CONN_STATE));
    wire        read_window = read_cnt || read_conn;
    wire        cnt_answer  = cnt_wait_reg && cnt_rd_done;
    wire        conn_answer = conn_wait_reg && win_rd_done;
    wire        read_gcnt   = (ar_addr_reg[11:6] == GCNT_BLOCK);
    wire        read_scnt   = (ar_addr_reg[11:6] == SCNT_BLOCK);

    // Sync counters padded to the 16 places of their block, which read zero
    // past the last counter
    wire [16*32-1:0] scnt_block = {{((16 - `STL_SCNT) * 32){1'b0}}, scnt_flat};

    assign s_axil_arready = !rst && !ar_full_reg;
    assign s_axil_rvalid  = !rst && rvalid_reg;
    assign s_axil_rdata   = rdata_reg;
    assign s_axil_rresp   = RESP_OKAY;

    always @(*) begin
        read_value = 32'd0;
        case (ar_addr_reg)
            `STL_REG_ID:          read_value = `STL_ID_VALUE;
            `STL_REG_BUILD:       read_value = BUILD_VALUE;
            `STL_REG_STATUS: begin
                read_value[0]    = init_done;
                read_value[1]    = engine_busy || cmd_valid;
                read_value[2]    = !queue_ready;
                read_value[12:8] = queue_level;
            end
            `STL_REG_CMD_LO:      read_value = cmd_lo_reg;
            `STL_REG_CMD_HI:      read_value = cmd_hi_reg;
            `STL_REG_ERR_INFO:    read_value = {err_recorded_reg, 19'd0, err_opcode_reg, err_code_reg};
            `STL_REG_ERR_COUNT:   read_value = err_count_reg;
            `STL_REG_DONE_COUNT:  read_value = done_count_reg;
            `STL_REG_ERR_CMD_LO:  read_value = err_command_reg[31:0];
            `STL_REG_ERR_CMD_HI:  read_value = err_command_reg[63:32];
            `STL_REG_TICK_PERIOD: read_value = tick_period;
            `STL_REG_IDLE_TMO:    read_value[7:0]  = idle_timeout;
            `STL_REG_CLOSE_TMO:   read_value[7:0]  = close_timeout;
            `STL_REG_SCAN_INTVL:  read_value[15:0] = scan_interval;
            `STL_REG_TEL_SCALE:   read_value[4:0]  = tel_scale;
            `STL_REG_PEND_SHIFT:  read_value[3:0]  = pend_shift;
            `STL_REG_TPEND_SHIFT: read_value[3:0]  = tree_pend_shift;
            `STL_REG_STALE_RATE:  read_value[15:0] = stale_rate;
            `STL_REG_EVENT_MASK:  read_value[`STL_EVENT_MASK_W-1:0] = event_mask;
            `STL_REG_ECC_INJECT: begin
                read_value[0]     = ecc_inject_arm;
                read_value[14:8]  = ecc_inject_bit_a;
                read_value[22:16] = ecc_inject_bit_b;
                read_value[24]    = ecc_inject_double;
            end
            `STL_REG_CNT_SELECT:  read_value[15:0] = cnt_select_reg;
            `STL_REG_SNAP_COUNT:  read_value = snap_count_reg;
            `STL_REG_SCAN_PASSES: read_value = scan_passes;
            `STL_REG_TICK:        read_value[`STL_TICK_W-1:0] = tick;
            `STL_REG_FLOWLET_TICK_PERIOD: read_value = flowlet_tick_period;
            `STL_REG_SCAN_FORCE:  read_value[15:0] = scan_force;
            `STL_REG_FTICK:       read_value[`STL_FTICK_W-1:0] = HAS_FLOWLET ? ftick : {`STL_FTICK_W{1'b0}};
            `STL_REG_RAMP_PERIOD: read_value = HAS_CONN ? ramp_period : 32'd0;
            `STL_REG_CONN_SELECT: read_value[11:0] = conn_select_reg;
            `STL_REG_RAMP_TIME:   read_value[15:0] = HAS_CONN ? ramp_time : 16'd0;
            `STL_REG_TEL_KIND:    read_value = tel_kind_count;
            `STL_REG_SYNC_ROLE:   read_value[1:0]  = sync_status[`STL_SST_ROLE];
            `STL_REG_SYNC_HB:     read_value[15:0] = sync_hb;
            `STL_REG_SYNC_STATUS_PERIOD: read_value[15:0] = sync_status_period;
            `STL_REG_SYNC_TIMEOUT: read_value[15:0] = sync_timeout;
            `STL_REG_WALK_INTVL:  read_value[15:0] = walk_intvl;
            `STL_REG_SYNC_STATUS: read_value = sync_status;
            `STL_REG_SYNC_SEQ:    read_value = sync_seq;
            `STL_REG_SYNC_PEER:   read_value = sync_peer;
            default: begin
                if (read_gcnt) begin
                    read_value = gcnt_flat[ar_addr_reg[5:2] * `STL_CNT_W +: `STL_CNT_W];
                end
                if (read_scnt) begin
                    read_value = scnt_block[ar_addr_reg[5:2] * 32 +: 32];
                end
            end
        endcase
    end

    // Connection window fields
    always @(*) begin
        conn_value = 32'd0;
        case (ar_addr_reg)
            `STL_REG_CONN_COUNT:  conn_value[`STL_CONN_CNT_W-1:0] = win_count;
            `STL_REG_CONN_LIMIT:  conn_value = {win_limit1, win_limit0};
            `STL_REG_CONN_STATE: begin
                conn_value[`STL_CS_STAGE]   = win_stage;
                conn_value[`STL_CS_RAMPING] = win_ramping;
                conn_value[`STL_CS_FULL0]   = win_full0;
                conn_value[`STL_CS_FULL1]   = win_full1;
                conn_value[`STL_CS_RAMP]    = win_ramp;
                conn_value[`STL_CS_ARMED]   = win_armed;
            end
            default: begin
            end
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            ar_full_reg   <= 1'b0;
            cnt_wait_reg  <= 1'b0;
            cnt_rd_valid  <= 1'b0;
            conn_wait_reg <= 1'b0;
            win_rd_valid  <= 1'b0;
            win_rd_slot   <= {SLOT_W{1'b0}};
            rvalid_reg    <= 1'b0;
            rdata_reg     <= 32'd0;
        end else begin
            cnt_rd_valid <= 1'b0;
            win_rd_valid <= 1'b0;

            if (s_axil_arvalid && s_axil_arready) begin
                ar_full_reg <= 1'b1;
                ar_addr_reg <= {s_axil_araddr[`STL_AXIL_ADDR_W-1:2], 2'b00};
            end else if (read_go && !read_window || cnt_answer || conn_answer) begin
                ar_full_reg <= 1'b0;
            end

            // Counter window reads wait for the frozen bank
            if (read_go && read_cnt) begin
                cnt_rd_valid <= 1'b1;
                cnt_rd_group <= cnt_select_reg[15:12];
                cnt_rd_index <= cnt_select_reg[11:0];
                cnt_wait_reg <= 1'b1;
            end else if (cnt_answer) begin
                cnt_wait_reg <= 1'b0;
            end

            // Connection window reads wait for the count store
            if (read_go && read_conn) begin
                win_rd_valid  <= 1'b1;
                win_rd_slot   <= conn_select_reg[SLOT_W-1:0];
                conn_wait_reg <= 1'b1;
            end else if (conn_answer) begin
                conn_wait_reg <= 1'b0;
            end

            if (read_go && !read_window) begin
                rvalid_reg <= 1'b1;
                rdata_reg  <= read_value;
            end else if (cnt_answer) begin
                rvalid_reg <= 1'b1;
                rdata_reg  <= cnt_rd_data;
            end else if (conn_answer) begin
                rvalid_reg <= 1'b1;
                rdata_reg  <= conn_value;
            end else if (s_axil_rready) begin
                rvalid_reg <= 1'b0;
            end
        end
    end

endmodule
