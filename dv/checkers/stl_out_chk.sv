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
    input  logic [1:0]            event_drops,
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
                                                               `STL_EVT_POOL_EMPTY, `STL_EVT_POOL_FULL});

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

    two_events_dropped: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        event_drops == 2'd2);

    decision_backpressure: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && !m_decision_tready);

    pool_full_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_event_tvalid && m_event_tready && m_event_tdata[`STL_EV_TYPE] == `STL_EVT_POOL_FULL);

    limit_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && m_decision_tready &&
        m_decision_tdata[`STL_DEC_STATUS] == `STL_STS_LIMIT);

    new_flowlet_sent: cover property (@(posedge clk) disable iff (rst || !reset_seen)
        m_decision_tvalid && m_decision_tready && m_decision_tdata[`STL_DEC_FLOWLET]);

endmodule
