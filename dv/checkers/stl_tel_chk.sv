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
    input  logic                    init_done,
    input  logic                    tel_init_done,
    input  logic                    tel_wr_valid,
    input  logic                    tel_wr_ready,
    input  logic                    tel_wr_kind,
    input  logic [SLOT_W-1:0]       tel_wr_slot,
    input  logic                    tel_wr_load_en,
    input  logic [`STL_LOAD_W-1:0]  tel_wr_load,
    input  logic                    cnt_tel_accept,
    input  logic                    cnt_tel_old,
    input  logic                    cnt_tel_unmapped,
    input  logic                    rec_push,
    input  logic                    rec_space,
    input  logic                    out_push,
    input  logic                    out_space,
    input  logic                    rec_ok,
    input  logic                    rec_grant,
    input  logic                    sweep_ok,
    input  logic                    sweep_grant,
    input  logic                    op_valid,
    input  logic [1:0]              op_kind,
    input  logic [SLOT_W-1:0]       op_slot,
    input  logic                    hold_valid,
    input  logic [SLOT_W-1:0]       hold_slot
);

    localparam logic [1:0] OP_RESET = 2'd2;

    logic record_taken;

    assign record_taken = s_tel_tvalid && s_tel_tready;

    // ------------------------------------------------------------------------
    // Stream and initialization
    // ------------------------------------------------------------------------
    ready_low_in_reset: assert property (@(posedge clk)
        rst |-> !s_tel_tready);

    ready_needs_init: assert property (@(posedge clk) disable iff (rst)
        s_tel_tready |-> init_done && tel_init_done);

    init_stays_done: assert property (@(posedge clk) disable iff (rst)
        tel_init_done |=> tel_init_done);

    one_count_per_record: assert property (@(posedge clk) disable iff (rst)
        record_taken |-> ##4 (cnt_tel_accept + cnt_tel_old + cnt_tel_unmapped == 2'd1));

    counts_exclusive: assert property (@(posedge clk) disable iff (rst)
        $onehot0({cnt_tel_accept, cnt_tel_old, cnt_tel_unmapped}));

    // ------------------------------------------------------------------------
    // Queues
    // ------------------------------------------------------------------------
    record_queue_never_full: assert property (@(posedge clk) disable iff (rst)
        rec_push |-> rec_space);

    write_queue_never_full: assert property (@(posedge clk) disable iff (rst)
        out_push |-> out_space);

    write_held_while_stalled: assert property (@(posedge clk) disable iff (rst)
        tel_wr_valid && !tel_wr_ready |=>
            tel_wr_valid && $stable(tel_wr_kind) && $stable(tel_wr_slot) &&
            $stable(tel_wr_load_en) && $stable(tel_wr_load));

    // ------------------------------------------------------------------------
    // Arbitration of records and sweep steps
    // ------------------------------------------------------------------------
    record_after_sweep: assert property (@(posedge clk) disable iff (rst)
        rec_ok && sweep_grant ##1 rec_ok |-> rec_grant);

    sweep_after_record: assert property (@(posedge clk) disable iff (rst)
        sweep_ok && rec_grant ##1 sweep_ok |-> sweep_grant);

    one_grant: assert property (@(posedge clk) disable iff (rst)
        !(rec_grant && sweep_grant));

    slot_not_reread: assert property (@(posedge clk) disable iff (rst)
        op_valid && (op_kind != OP_RESET) && hold_valid |-> op_slot != hold_slot);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    records_meet_sweep: cover property (@(posedge clk) disable iff (rst)
        rec_ok && sweep_ok);

    stale_written: cover property (@(posedge clk) disable iff (rst)
        tel_wr_valid && tel_wr_ready && tel_wr_kind == `STL_TW_STALE);

    load_writes_stalled: cover property (@(posedge clk) disable iff (rst)
        tel_wr_valid && !tel_wr_ready);

endmodule
