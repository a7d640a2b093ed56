// ============================================================================
// stl_out_chk.sv : assertions of the output streams and queues
// ============================================================================
`include "stl_defs.vh"

module stl_out_chk (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  out_init_done,
    input  logic                  lookup_accept,
    input  logic                  credit_ok,
    input  logic                  dec_valid,
    input  logic                  dec_ready,
    input  logic [5:0]            queue_count,
    input  logic                  dec_out_valid,
    input  logic                  m_decision_tvalid,
    input  logic                  m_decision_tready,
    input  logic [`STL_DEC_W-1:0] m_decision_tdata,
    input  logic                  m_event_tvalid,
    input  logic                  m_event_tready,
    input  logic [`STL_EV_W-1:0]  m_event_tdata,
    input  logic                  ev0_valid,
    input  logic [`STL_EV_W-1:0]  ev0_data,
    input  logic                  ev1_valid,
    input  logic [`STL_EV_W-1:0]  ev1_data,
    input  logic                  ev2_valid,
    input  logic                  ev2_ready,
    input  logic [`STL_EV_W-1:0]  ev2_data,
    input  logic [`STL_EVENT_MASK_W-1:0] event_mask,
    input  logic [1:0]            event_drops,
    input  logic [1:0]            ev2_lost,
    input  logic [`STL_GCNT*`STL_CNT_W-1:0] gcnt_flat,
    input  logic [5:0]            event_level,
    input  logic                  cnt_rd_valid,
    input  logic                  cnt_rd_done,
    input  logic                  snap_req,
    input  logic                  snap_done
);

    // First reset
    logic reset_seen;

    stl_chk_reset_seen u_reset_seen (
        .clk  (clk),
        .rst  (rst),
        .seen (reset_seen)
    );

    localparam int DEPTH    = `STL_DEC_FIFO_DEPTH;
    localparam int EV_DEPTH = `STL_EV_FIFO_DEPTH;

    // ------------------------------------------------------------------------
    // Reference counts
    // ------------------------------------------------------------------------
    int unsigned in_flight;
    int unsigned pushed;
    int unsigned sent;
    logic        read_busy;
    logic        snap_busy;

    always_ff @(posedge clk) begin
        if (rst) begin
            in_flight <= 0;
            pushed    <= 0;
            sent      <= 0;
            read_busy <= 1'b0;
            snap_busy <= 1'b0;
        end else begin
            in_flight <= in_flight + lookup_accept - dec_valid;
            pushed    <= pushed + dec_valid;
            sent      <= sent + (m_decision_tvalid && m_decision_tready);
            if (cnt_rd_valid) begin
                read_busy <= 1'b1;
            end else if (cnt_rd_done) begin
                read_busy <= 1'b0;
            end
            if (snap_req) begin
                snap_busy <= 1'b1;
            end else if (snap_done) begin
                snap_busy <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Decision stream
    // ------------------------------------------------------------------------
    decision_low_in_reset: assert property (@(posedge clk)
        rst |-> !m_decision_tvalid);

    decision_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && !m_decision_tready |=>
            m_decision_tvalid && $stable(m_decision_tdata));

    no_decision_without_lookup: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid |-> in_flight > 0);

    queue_never_overflows: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        dec_valid |-> dec_ready);

    credit_covers_flight: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        in_flight + queue_count <= DEPTH);

    credit_leaves_room: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        credit_ok |-> in_flight + queue_count + 1 <= DEPTH);

    reserved_bits_zero: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid |-> m_decision_tdata[`STL_DEC_W-1:`STL_DEC_FLOWLET+1] == '0);

    no_decision_lost: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        pushed - sent == queue_count + dec_out_valid);

    // ------------------------------------------------------------------------
    // Event stream
    // ------------------------------------------------------------------------
    event_low_in_reset: assert property (@(posedge clk)
        rst |-> !m_event_tvalid);

    event_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid && !m_event_tready |=> m_event_tvalid && $stable(m_event_tdata));

    event_type_known: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid |-> m_event_tdata[`STL_EV_TYPE] inside {`STL_EVT_EVICTED, `STL_EVT_REHOMED,
                                                               `STL_EVT_ECC_CORR, `STL_EVT_ECC_LOST,
                                                               `STL_EVT_POOL_EMPTY, `STL_EVT_POOL_FULL,
                                                               `STL_EVT_SYNC});

    event_level_bounded: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        event_level <= EV_DEPTH);

    event_valid_when_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid |-> event_level != 0);

    event_reaches_output: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        event_level != 0 && !m_event_tvalid |=> m_event_tvalid);

    drop_only_when_full: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (event_drops == 2'd2 |-> event_level == EV_DEPTH) and
        (event_drops == 2'd1 |-> event_level >= EV_DEPTH - 1));

    // ------------------------------------------------------------------------
    // Event sources against a queue model
    // ------------------------------------------------------------------------
    // The model writes the enabled events of a clock in source order while
    // the queue has places, counting the output register as one, and drops
    // the rest. The third source counts only in a clock in which it is taken.
    function automatic logic type_enabled(logic [`STL_EV_W-1:0] data,
                                          logic [`STL_EVENT_MASK_W-1:0] mask);
        logic [3:0] kind;
        kind = data[`STL_EV_TYPE];
        return !kind[3] && mask[kind[2:0]];
    endfunction

    logic [`STL_EV_W-1:0] model_queue [$];
    logic                 kept0;
    logic                 kept1;
    logic                 on2;
    logic                 kept2;
    int unsigned          model_offered;
    int unsigned          model_room;
    int unsigned          model_drops;

    assign kept0 = ev0_valid && type_enabled(ev0_data, event_mask);
    assign kept1 = ev1_valid && type_enabled(ev1_data, event_mask);
    assign on2   = type_enabled(ev2_data, event_mask);
    assign kept2 = ev2_valid && ev2_ready && on2;

    always_comb begin
        model_offered = 32'(kept0) + 32'(kept1) + 32'(kept2);
        model_room    = EV_DEPTH - model_queue.size();
        model_drops   = (model_offered > model_room) ? model_offered - model_room : 0;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            model_queue.delete();
        end else begin
            automatic int unsigned room = model_room;
            if (m_event_tvalid && m_event_tready && model_queue.size() != 0) begin
                void'(model_queue.pop_front());
            end
            if (kept0 && room != 0) begin
                model_queue.push_back(ev0_data);
                room--;
            end
            if (kept1 && room != 0) begin
                model_queue.push_back(ev1_data);
                room--;
            end
            if (kept2 && room != 0) begin
                model_queue.push_back(ev2_data);
            end
        end
    end

    event_in_model_order: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid |-> model_queue.size() != 0 && m_event_tdata == model_queue[0]);

    event_level_as_model: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        event_level == model_queue.size());

    event_drops_as_model: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        event_drops == model_drops);

    // EVENT_DROP takes the drops of this queue and the SYNC events lost in
    // the sync unit, two clocks later
    localparam logic [31:0] COUNT_TOP = 32'hFFFF_FFFF;

    wire [31:0] drop_counter = gcnt_flat[`STL_GC_EVENT_DROP*`STL_CNT_W +: 32];
    wire [31:0] drops_now    = 32'(event_drops) +
                               (type_enabled(`STL_EV_W'(`STL_EVT_SYNC), event_mask) ? 32'(ev2_lost) : 32'd0);

    event_drop_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        !$past(rst) && !$past(rst, 2) && $past(drop_counter, 2) < COUNT_TOP - 8 |->
            drop_counter == $past(drop_counter) + $past(drops_now, 2));

    sync_event_drop_counted: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev2_lost != 2'd0 && type_enabled(`STL_EV_W'(`STL_EVT_SYNC), event_mask) &&
        drop_counter < COUNT_TOP - 8 |-> ##2 drop_counter > $past(drop_counter, 2));

    sync_event_held: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev2_valid && !ev2_ready |=> ev2_valid && $stable(ev2_data));

    // A third event is taken only into a place the other two leave free
    sync_event_behind_others: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev2_valid && ev2_ready && on2 |-> !(kept0 && kept1));

    sync_event_waits_only_for_others: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        ev2_valid && !ev2_ready |-> kept0 && kept1);

    // ------------------------------------------------------------------------
    // Counter control
    // ------------------------------------------------------------------------
    init_stays_done: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        out_init_done |=> out_init_done);

    one_read_at_a_time: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_rd_valid |-> !read_busy);

    read_only_when_asked: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        cnt_rd_done |-> read_busy);

    snapshot_only_when_asked: assert property (@(posedge clk) disable iff (rst || !reset_seen)
        snap_done |-> snap_busy);

    // ------------------------------------------------------------------------
    // Coverage
    // ------------------------------------------------------------------------
    queue_full_of_credit: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        !credit_ok && in_flight + queue_count == DEPTH);

    sync_event_lost_counted: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev2_lost != 2'd0 && type_enabled(`STL_EV_W'(`STL_EVT_SYNC), event_mask));

    two_events_dropped: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        event_drops == 2'd2);

    decision_backpressure: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && !m_decision_tready);

    sync_event_waited: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        ev2_valid && !ev2_ready);

    sync_event_beside_other: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        kept2 && (kept0 || kept1));

    sync_event_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid && m_event_tready && m_event_tdata[`STL_EV_TYPE] == `STL_EVT_SYNC);

    pool_full_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid && m_event_tready && m_event_tdata[`STL_EV_TYPE] == `STL_EVT_POOL_FULL);

    limit_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && m_decision_tready &&
        m_decision_tdata[`STL_DEC_STATUS] == `STL_STS_LIMIT);

    new_flowlet_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && m_decision_tready && m_decision_tdata[`STL_DEC_FLOWLET]);

endmodule
