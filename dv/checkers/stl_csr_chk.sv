// ============================================================================
// stl_csr_chk.sv : assertions of the register port and configuration bus
// ============================================================================
`include "stl_defs.vh"

module stl_csr_chk #(
    parameter int HAS_FTAB = 1,
    parameter int SLOT_W   = 12,
    parameter int POOL_W   = 8
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        s_axil_awvalid,
    input  logic                        s_axil_awready,
    input  logic [`STL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                        s_axil_wvalid,
    input  logic                        s_axil_wready,
    input  logic [31:0]                 s_axil_wdata,
    input  logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic [1:0]                  s_axil_bresp,
    input  logic                        s_axil_arvalid,
    input  logic                        s_axil_arready,
    input  logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,
    input  logic [31:0]                 s_axil_rdata,
    input  logic [1:0]                  s_axil_rresp,
    input  logic                        init_done,
    input  logic                        csr_init_done,
    input  logic [4:0]                  queue_level,
    input  logic                        cmd_pop,
    input  logic                        engine_busy,
    input  logic                        done_valid,
    input  logic                        win_rd_valid,
    input  logic                        win_rd_done,
    input  logic                        cfg_valid,
    input  logic [`STL_CFG_KIND_W-1:0]  cfg_kind,
    input  logic [`STL_CFG_ADDR_W-1:0]  cfg_addr,
    input  logic [`STL_CFG_DATA_W-1:0]  cfg_data,
    input  logic                        role_wr_valid,
    input  logic [1:0]                  role_wr_data,
    input  logic                        walk_req
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int N_SLOTS = 1 << SLOT_W;
    localparam int N_POOLS = 1 << POOL_W;
    localparam int ROWS    = N_SLOTS / `STL_BANKS;

    // ------------------------------------------------------------------------
    // Outstanding transfers
    // ------------------------------------------------------------------------
    int unsigned aw_taken;
    int unsigned w_taken;
    int unsigned b_sent;
    int unsigned ar_taken;
    int unsigned r_sent;
    logic        cmd_hi_write;
    logic [7:0]  last_epoch [N_POOLS];
    logic        reset_past;

    always_ff @(posedge clk) begin
        reset_past <= rst;
        if (rst) begin
            aw_taken <= 0;
            w_taken  <= 0;
            b_sent   <= 0;
            ar_taken <= 0;
            r_sent   <= 0;
            for (int p = 0; p < N_POOLS; p++) begin
                last_epoch[p] <= 8'd0;
            end
        end else begin
            aw_taken <= aw_taken + (s_axil_awvalid && s_axil_awready);
            w_taken  <= w_taken + (s_axil_wvalid && s_axil_wready);
            b_sent   <= b_sent + (s_axil_bvalid && s_axil_bready);
            ar_taken <= ar_taken + (s_axil_arvalid && s_axil_arready);
            r_sent   <= r_sent + (s_axil_rvalid && s_axil_rready);
            if (cfg_valid && (cfg_kind == `STL_CFG_DESC)) begin
                last_epoch[cfg_addr[POOL_W-1:0]] <= cfg_data[`STL_DESC_EPOCH];
            end
        end
        if (s_axil_awvalid && s_axil_awready) begin
            cmd_hi_write <= ({s_axil_awaddr[`STL_AXIL_ADDR_W-1:2], 2'b00} == `STL_REG_CMD_HI);
        end
    end

    // ------------------------------------------------------------------------
    // AXI4-Lite slave
    // ------------------------------------------------------------------------
    quiet_in_reset: assert property (@(posedge clk)
        rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                !s_axil_bvalid && !s_axil_rvalid);

    response_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

    read_data_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_rvalid && !s_axil_rready |=>
            s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));

    response_after_write: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_bvalid |-> (aw_taken > b_sent) && (w_taken > b_sent));

    data_after_read: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_rvalid |-> ar_taken > r_sent);

    one_write_outstanding: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        aw_taken <= b_sent + 2 && w_taken <= b_sent + 2);

    reads_okay: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_rvalid |-> s_axil_rresp == 2'b00);

    slverr_only_for_full_queue: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_bvalid && s_axil_bresp != 2'b00 |-> s_axil_bresp == 2'b10 && cmd_hi_write);

    // ------------------------------------------------------------------------
    // Command queue and engine
    // ------------------------------------------------------------------------
    queue_bounded: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        queue_level <= 5'd16);

    commands_wait_for_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cmd_pop |-> init_done);

    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        csr_init_done |=> csr_init_done);

    // ------------------------------------------------------------------------
    // Configuration bus
    // ------------------------------------------------------------------------
    // The bus register still shows its last value in the clock in which rst
    // is first sampled high. Every unit behind the bus is in reset in that
    // clock and its RAM rows are swept afterwards, so quiet is required from
    // the next clock on.
    bus_quiet_in_reset: assert property (@(posedge clk)
        rst |=> !cfg_valid);

    bus_quiet_in_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !init_done |-> !cfg_valid);

    // $past never reaches back to a reset edge. A disable condition reads
    // current values, in which reset_past already holds the rst of this
    // edge, so it is read through $sampled.
    bus_only_for_commands: assert property (@(posedge clk)
        disable iff (rst || !reset_seen || $sampled(reset_past))
        cfg_valid |-> $past(engine_busy));

    bus_kind_known: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid |-> cfg_kind inside {`STL_CFG_DESC, `STL_CFG_SLOT, `STL_CFG_LIST,
                                       `STL_CFG_SRC, `STL_CFG_TSLOT, `STL_CFG_DIRTY});

    bus_slot_in_range: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind inside {`STL_CFG_SLOT, `STL_CFG_TSLOT, `STL_CFG_DIRTY} |->
            cfg_addr < N_SLOTS);

    bus_row_in_range: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_LIST |->
            cfg_addr[`STL_CFGL_ROW] < ROWS && cfg_data[`STL_CFG_DATA_W-1:SLOT_W-3] == '0);

    bus_pool_in_range: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_DESC |-> cfg_addr < N_POOLS);

    // Flowlet mode needs the flow table
    descriptor_gap: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_DESC |->
            (cfg_data >> `STL_DESC_W) == '0 &&
            (HAS_FTAB != 0 || cfg_data[`STL_DESC_GAP] == '0));

    // POOL_KEY refuses a key without a term, and reset keys on depth
    descriptor_keyed: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_DESC |->
            cfg_data[`STL_DESC_KEY_DEPTH] || cfg_data[`STL_DESC_KEY_ECN]);

    // Each commit moves the pool to the next epoch, modulo 256
    epoch_advances: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_DESC |->
            cfg_data[`STL_DESC_VALID] &&
            cfg_data[`STL_DESC_EPOCH] == 8'(last_epoch[cfg_addr[POOL_W-1:0]] + 8'd1));

    // Limit, ramp code and count clear are member configuration of the flow
    // table builds, and a ramp code always comes with a limit
    slot_word_fields: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_SLOT |->
            cfg_data[`STL_CFG_DATA_W-1:`STL_CFGS_CLEAR+1] == '0 &&
            (cfg_data[`STL_CFGS_RAMP] == '0 || cfg_data[`STL_CFGS_LIMIT] != '0) &&
            (HAS_FTAB != 0 || {cfg_data[`STL_CFGS_CLEAR], cfg_data[`STL_CFGS_RAMP],
                               cfg_data[`STL_CFGS_LIMIT]} == '0));

    clear_only_on_add: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_SLOT && cfg_data[`STL_CFGS_CLEAR] |->
            cfg_data[`STL_CFGS_RESET] && cfg_data[`STL_CFGS_ADMIN] == `STL_ADMIN_UP);

    // The connection unit needs eight clocks after MEMBER_ADD's slot word to
    // put the shadow full bit in force before the command is counted
    add_settles_before_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_SLOT && cfg_data[`STL_CFGS_RESET] |->
            !done_valid [*8]);

    // ------------------------------------------------------------------------
    // Connection window
    // ------------------------------------------------------------------------
    logic win_waiting;

    always_ff @(posedge clk) begin
        if (rst) begin
            win_waiting <= 1'b0;
        end else if (win_rd_done) begin
            win_waiting <= 1'b0;
        end else if (win_rd_valid) begin
            win_waiting <= 1'b1;
        end
    end

    window_needs_ftab: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        win_rd_valid |-> HAS_FTAB != 0);

    one_window_read: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        win_rd_valid |-> !win_waiting);

    window_read_waits: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        win_waiting |-> !s_axil_rvalid);

    // ------------------------------------------------------------------------
    // Sync strobes
    // ------------------------------------------------------------------------
    // Writes are matched to their responses in order. A response starts
    // where bvalid rises, because the slave holds bvalid low for a clock
    // between two responses.
    logic [11:0] write_addresses [$];
    logic [31:0] write_words [$];
    logic        bvalid_past;
    logic        response_start;
    logic [11:0] response_addr;
    logic [31:0] response_word;

    assign response_start = s_axil_bvalid && !bvalid_past;
    assign response_addr  = (write_addresses.size() != 0) ? write_addresses[0] : 12'hFFF;
    assign response_word  = (write_words.size() != 0) ? write_words[0] : 32'd0;

    always_ff @(posedge clk) begin
        if (rst) begin
            bvalid_past <= 1'b0;
            write_addresses.delete();
            write_words.delete();
        end else begin
            bvalid_past <= s_axil_bvalid;
            if (response_start && write_addresses.size() != 0 && write_words.size() != 0) begin
                void'(write_addresses.pop_front());
                void'(write_words.pop_front());
            end
            if (s_axil_awvalid && s_axil_awready) begin
                write_addresses.push_back({s_axil_awaddr[`STL_AXIL_ADDR_W-1:2], 2'b00});
            end
            if (s_axil_wvalid && s_axil_wready) begin
                write_words.push_back(s_axil_wdata);
            end
        end
    end

    strobes_low_in_reset: assert property (@(posedge clk)
        rst |=> !role_wr_valid && !walk_req);

    response_has_write: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        response_start |-> write_addresses.size() != 0 && write_words.size() != 0);

    role_strobe_per_write: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        role_wr_valid == (response_start && response_addr == `STL_REG_SYNC_ROLE));

    role_value_written: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        role_wr_valid |-> role_wr_data == response_word[1:0]);

    walk_strobe_per_write: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_req == (response_start && response_addr == `STL_REG_SYNC_CTRL && response_word[0]));

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    role_written: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        role_wr_valid);

    walk_requested: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        walk_req);

    queue_filled: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        queue_level == 5'd16);

    push_refused: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        s_axil_bvalid && s_axil_bresp == 2'b10);

    commit_seen: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_DESC);

    ecn_keyed_commit: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_DESC && cfg_data[`STL_DESC_KEY_ECN]);

    limit_added: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_SLOT && cfg_data[`STL_CFGS_RESET] &&
        cfg_data[`STL_CFGS_RAMP] != '0);

    count_cleared: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        cfg_valid && cfg_kind == `STL_CFG_SLOT && cfg_data[`STL_CFGS_CLEAR]);

    window_read: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        win_rd_valid);

endmodule
