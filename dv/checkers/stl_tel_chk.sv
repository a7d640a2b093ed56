// ============================================================================
// stl_tel_chk.sv : assertions of the telemetry unit
// ============================================================================
`include "stl_defs.vh"

module stl_tel_chk #(
    parameter SLOT_W = `STL_DEF_SLOT_W
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    s_tel_tvalid,
    input  logic                    s_tel_tready,
    input  logic [`STL_TEL_W-1:0]   s_tel_tdata,
    input  logic                    init_done,
    input  logic                    tel_init_done,
    input  logic                    tel_wr_valid,
    input  logic                    tel_wr_ready,
    input  logic                    tel_wr_kind,
    input  logic [SLOT_W-1:0]       tel_wr_slot,
    input  logic                    tel_wr_load_en,
    input  logic [`STL_LOAD_W-1:0]  tel_wr_load,
    input  logic                    tel_wr_ecn_en,
    input  logic [`STL_LOAD_W-1:0]  tel_wr_ecn,
    input  logic                    tel_wr_fresh,
    input  logic                    tel_wr_retire,
    input  logic                    tel_wr_pclear,
    input  logic                    cnt_tel_accept,
    input  logic                    cnt_tel_old,
    input  logic                    cnt_tel_unmapped,
    input  logic                    cnt_tel_kind,
    input  logic                    r3_take,
    input  logic [3:0]              r3_entries,
    input  logic                    fan_valid,
    input  logic                    rec_grant,
    input  logic                    rec_last,
    input  logic                    credit_ok,
    input  logic                    out_push,
    input  logic                    out_space,
    input  logic                    tslot_push,
    input  logic                    tslot_space,
    input  logic                    tslot_valid,
    input  logic                    tslot_grant,
    input  logic                    sweep_req,
    input  logic                    sweep_grant,
    input  logic                    op_valid,
    input  logic [1:0]              op_kind,
    input  logic [SLOT_W-1:0]       op_slot,
    input  logic                    hold_valid,
    input  logic [SLOT_W-1:0]       hold_slot
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam logic [1:0] OP_RESET = 2'd2;

    // Clocks from stage 3 of a record to its first write, less one
    localparam int WRITE_START = 6;

    // Longest wait of a slot reset and of a sweep step
    localparam int TSLOT_LIMIT = 12;
    localparam int SWEEP_LIMIT = 16;

    logic record_taken;
    logic accept_write;
    logic stale_write;

    assign record_taken = s_tel_tvalid && s_tel_tready;
    assign accept_write = tel_wr_valid && tel_wr_ready && (tel_wr_kind == `STL_TW_ACCEPT);
    assign stale_write  = tel_wr_valid && tel_wr_ready && (tel_wr_kind == `STL_TW_STALE);

    // ------------------------------------------------------------------------
    // Reference schedule and wait counters
    // ------------------------------------------------------------------------
    logic [15:0] expected_writes;
    logic [3:0]  entry_mask;
    logic [3:0]  unknown_kinds;
    int          tslot_wait;
    int          sweep_wait;

    always_comb begin
        case ($countones(r3_entries))
            1:       entry_mask = 4'b0001;
            2:       entry_mask = 4'b0011;
            3:       entry_mask = 4'b0111;
            4:       entry_mask = 4'b1111;
            default: entry_mask = 4'b0000;
        endcase
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            expected_writes <= '0;
            unknown_kinds   <= '0;
            tslot_wait      <= 0;
            sweep_wait      <= 0;
        end else begin
            expected_writes <= (expected_writes >> 1) |
                               (r3_take ? (16'(entry_mask) << WRITE_START) : 16'd0);
            unknown_kinds   <= {unknown_kinds[2:0], record_taken && (s_tel_tdata[`STL_TEL_KIND] >= 2'd2)};
            tslot_wait      <= (tslot_valid && !tslot_grant) ? tslot_wait + 1 : 0;
            sweep_wait      <= (sweep_req && !sweep_grant) ? sweep_wait + 1 : 0;
        end
    end

    // ------------------------------------------------------------------------
    // Stream and initialization
    // ------------------------------------------------------------------------
    ready_low_in_reset: assert property (@(posedge clk)
        rst |-> !s_tel_tready);

    ready_needs_init: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_tel_tready |-> init_done && tel_init_done);

    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_init_done |=> tel_init_done);

    records_four_apart: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        record_taken |=> !s_tel_tready [*3]);

    one_count_per_record: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        record_taken |-> ##4 $onehot({cnt_tel_accept, cnt_tel_old, cnt_tel_unmapped, cnt_tel_kind}));

    counts_exclusive: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        $onehot0({cnt_tel_accept, cnt_tel_old, cnt_tel_unmapped, cnt_tel_kind}));

    // Kinds 2 and 3 are counted as such and never reach another check
    unknown_kind_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_tel_kind == unknown_kinds[3]);

    // ------------------------------------------------------------------------
    // Fixed write schedule of records
    // ------------------------------------------------------------------------
    // The load unit orders pending clears by this schedule: mapped entries
    // leave 9 to 12 clocks after acceptance, one a clock, and nothing else
    // ever delays them.
    writes_on_schedule: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write == expected_writes[0]);

    fan_out_free_for_next: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        r3_take |-> !fan_valid || (rec_grant && rec_last));

    entry_never_waits: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        fan_valid |-> rec_grant && credit_ok && !(hold_valid && (hold_slot == op_slot)));

    writes_never_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tel_wr_valid |-> tel_wr_ready);

    // ------------------------------------------------------------------------
    // Write flags
    // ------------------------------------------------------------------------
    // A record publishes only its own kind, retires only when in the key,
    // and clears both generations only as its retire. Stale writes carry
    // none of the record flags.
    one_kind_published: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write |-> !(tel_wr_load_en && tel_wr_ecn_en));

    retire_in_key: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write && tel_wr_retire |-> tel_wr_fresh);

    pclear_with_retire: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write && tel_wr_pclear |-> tel_wr_retire);

    stale_write_plain: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        stale_write |-> !tel_wr_ecn_en && !tel_wr_fresh && !tel_wr_retire && !tel_wr_pclear);

    // ------------------------------------------------------------------------
    // Queues and waits
    // ------------------------------------------------------------------------
    write_queue_never_full: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_push |-> out_space);

    reset_queue_never_full: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tslot_push |-> tslot_space);

    reset_wait_bounded: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        tslot_wait < TSLOT_LIMIT);

    sweep_wait_bounded: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        sweep_wait < SWEEP_LIMIT);

    one_grant: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        $onehot0({rec_grant, tslot_grant, sweep_grant}));

    slot_not_reread: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        op_valid && (op_kind != OP_RESET) && hold_valid |-> op_slot != hold_slot);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    records_back_to_back: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        record_taken ##4 record_taken);

    sweep_waits_for_record: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        sweep_req && rec_grant);

    reset_waits_for_record: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        tslot_valid && rec_grant);

    stale_written: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        stale_write);

    unknown_kind_dropped: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_tel_kind);

    ecn_published: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write && tel_wr_ecn_en);

    record_out_of_key: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write && !tel_wr_fresh);

    pending_cleared: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        accept_write && tel_wr_pclear);

endmodule
