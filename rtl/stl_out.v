// ============================================================================
// stl_out.v : decision stream, event queue and counters
// ============================================================================
`include "stl_defs.vh"

module stl_out #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter POOL_W = `STL_DEF_POOL_W
) (
    input  wire                            clk,
    input  wire                            rst,
    output wire                            out_init_done,

    output wire                            m_decision_tvalid,
    input  wire                            m_decision_tready,
    output wire [`STL_DEC_W-1:0]           m_decision_tdata,

    output wire                            m_event_tvalid,
    input  wire                            m_event_tready,
    output wire [`STL_EV_W-1:0]            m_event_tdata,

    input  wire                            lookup_accept,
    output wire                            credit_ok,

    input  wire                            dec_valid,
    input  wire [`STL_DEC_W-1:0]           dec_data,

    input  wire                            ev0_valid,
    input  wire [`STL_EV_W-1:0]            ev0_data,
    input  wire                            ev1_valid,
    input  wire [`STL_EV_W-1:0]            ev1_data,
    input  wire                            ev2_valid,
    output wire                            ev2_ready,
    input  wire [`STL_EV_W-1:0]            ev2_data,
    input  wire [1:0]                      ev2_lost,
    input  wire [`STL_EVENT_MASK_W-1:0]    event_mask,

    input  wire                            cnt_valid,
    input  wire [POOL_W-1:0]               cnt_pool,
    input  wire [SLOT_W-1:0]               cnt_slot,
    input  wire [`STL_CF_W-1:0]            cnt_flags,
    input  wire                            gcnt_inserted,
    input  wire [3:0]                      gcnt_aged,
    input  wire [3:0]                      gcnt_closed,
    input  wire                            gcnt_reset,
    input  wire                            gcnt_evicted,
    input  wire [3:0]                      gcnt_ecc_lost,
    input  wire [3:0]                      gcnt_purged,
    input  wire                            gcnt_sync_added,
    input  wire                            gcnt_sync_removed,
    input  wire                            gcnt_scan,
    input  wire [3:0]                      ecc_corr_count,
    input  wire                            tel_cnt_accept,
    input  wire                            tel_cnt_old,
    input  wire                            tel_cnt_unmapped,
    input  wire                            tel_cnt_kind,

    output wire [`STL_GCNT*`STL_CNT_W-1:0] gcnt_flat,
    output wire [`STL_CNT_W-1:0]           tel_kind_count,
    input  wire                            cnt_rd_valid,
    input  wire [3:0]                      cnt_rd_group,
    input  wire [11:0]                     cnt_rd_index,
    output wire                            cnt_rd_done,
    output wire [`STL_CNT_W-1:0]           cnt_rd_data,
    input  wire                            snap_req,
    output wire                            snap_done
);

    localparam DEPTH   = `STL_DEC_FIFO_DEPTH;
    localparam DEPTH_W = $clog2(DEPTH);

    // ------------------------------------------------------------------------
    // Decision queue
    // ------------------------------------------------------------------------
    wire                  dec_ready;
    wire                  queue_valid;
    wire [`STL_DEC_W-1:0] queue_data;
    wire [DEPTH_W:0]      queue_count;
    wire                  queue_pop;

    reg                   dec_out_valid_reg;
    reg  [`STL_DEC_W-1:0] dec_out_data_reg;

    stl_fifo #(
        .WIDTH   (`STL_DEC_W),
        .DEPTH_W (DEPTH_W)
    ) u_dec_fifo (
        .clk     (clk),
        .rst     (rst),
        .s_valid (dec_valid),
        .s_ready (dec_ready),
        .s_data  (dec_data),
        .m_valid (queue_valid),
        .m_ready (queue_pop),
        .m_data  (queue_data),
        .count   (queue_count)
    );

    wire decision_sent = m_decision_tvalid && m_decision_tready;

    assign queue_pop = queue_valid && (!dec_out_valid_reg || m_decision_tready);

    always @(posedge clk) begin
        if (rst) begin
            dec_out_valid_reg <= 1'b0;
        end else if (queue_pop) begin
            dec_out_valid_reg <= 1'b1;
        end else if (m_decision_tready) begin
            dec_out_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (queue_pop) begin
            dec_out_data_reg <= queue_data;
        end
    end

    assign m_decision_tvalid = !rst && dec_out_valid_reg;
    assign m_decision_tdata  = dec_out_data_reg;

    // ------------------------------------------------------------------------
    // Lookup credit
    // ------------------------------------------------------------------------
    // owed_reg counts the lookups accepted and not yet moved out of the
    // queue, which is the lookups in flight plus the queue occupancy.
    reg [DEPTH_W:0] owed_reg;
    reg             credit_reg;

    wire [DEPTH_W:0] owed_next = owed_reg + {{DEPTH_W{1'b0}}, lookup_accept} -
                                 {{DEPTH_W{1'b0}}, queue_pop};

    always @(posedge clk) begin
        if (rst) begin
            owed_reg   <= {(DEPTH_W + 1){1'b0}};
            credit_reg <= 1'b0;
        end else begin
            owed_reg   <= owed_next;
            credit_reg <= (owed_next < DEPTH[DEPTH_W:0]);
        end
    end

    assign credit_ok = credit_reg;

    // ------------------------------------------------------------------------
    // Event queue
    // ------------------------------------------------------------------------
    wire [1:0] event_drops;
    wire [5:0] event_level;

    // SYNC events lost in the sync unit count as drops unless their type is
    // masked, in which case they would never have been queued
    localparam [3:0] SYNC_TYPE = `STL_EVT_SYNC;

    wire       sync_on        = event_mask[SYNC_TYPE[2:0]];
    wire [1:0] sync_lost      = sync_on ? ev2_lost : 2'd0;
    wire [2:0] event_drop_sum = {1'b0, event_drops} + {1'b0, sync_lost};

    stl_out_evq u_evq (
        .clk            (clk),
        .rst            (rst),
        .ev0_valid      (ev0_valid),
        .ev0_data       (ev0_data),
        .ev1_valid      (ev1_valid),
        .ev1_data       (ev1_data),
        .ev2_valid      (ev2_valid),
        .ev2_ready      (ev2_ready),
        .ev2_data       (ev2_data),
        .event_mask     (event_mask),
        .m_event_tvalid (m_event_tvalid),
        .m_event_tready (m_event_tready),
        .m_event_tdata  (m_event_tdata),
        .drop_count     (event_drops),
        .level          (event_level)
    );

    // ------------------------------------------------------------------------
    // Global counters
    // ------------------------------------------------------------------------
    stl_out_gcnt u_gcnt (
        .clk           (clk),
        .rst           (rst),
        .inserted      (gcnt_inserted),
        .aged          (gcnt_aged),
        .closed        (gcnt_closed),
        .reset_deleted (gcnt_reset),
        .evicted       (gcnt_evicted),
        .ecc_lost      (gcnt_ecc_lost),
        .ecc_corr      (ecc_corr_count),
        .purged        (gcnt_purged),
        .sync_added    (gcnt_sync_added),
        .sync_removed  (gcnt_sync_removed),
        .tel_accept    (tel_cnt_accept),
        .tel_old       (tel_cnt_old),
        .tel_unmapped  (tel_cnt_unmapped),
        .tel_kind      (tel_cnt_kind),
        .event_drop    (event_drop_sum),
        .lookup        (lookup_accept),
        .decision      (decision_sent),
        .scan          (gcnt_scan),
        .gcnt_flat     (gcnt_flat),
        .kind_count    (tel_kind_count)
    );

    // ------------------------------------------------------------------------
    // Snapshot counters
    // ------------------------------------------------------------------------
    stl_out_snap #(
        .SLOT_W (SLOT_W),
        .POOL_W (POOL_W)
    ) u_snap (
        .clk            (clk),
        .rst            (rst),
        .snap_init_done (out_init_done),
        .cnt_valid      (cnt_valid),
        .cnt_pool       (cnt_pool),
        .cnt_slot       (cnt_slot),
        .cnt_flags      (cnt_flags),
        .snap_req       (snap_req),
        .snap_done      (snap_done),
        .cnt_rd_valid   (cnt_rd_valid),
        .cnt_rd_group   (cnt_rd_group),
        .cnt_rd_index   (cnt_rd_index),
        .cnt_rd_done    (cnt_rd_done),
        .cnt_rd_data    (cnt_rd_data)
    );

    wire unused_levels = &{1'b0, dec_ready, queue_count, event_level};

endmodule
