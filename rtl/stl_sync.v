// ============================================================================
// stl_sync.v : active-standby state sync unit
// ============================================================================
`include "stl_defs.vh"

module stl_sync #(
    parameter HAS_TREE   = `STL_DEF_HAS_TREE,
    parameter HAS_WEIGHT = `STL_DEF_HAS_WEIGHT,
    parameter HAS_ECC    = `STL_DEF_HAS_ECC,
    parameter HAS_FTAB   = `STL_DEF_HAS_FTAB,
    parameter SLOT_W     = `STL_DEF_SLOT_W,
    parameter POOL_W     = `STL_DEF_POOL_W,
    parameter BKT_W      = `STL_DEF_BKT_W
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             init_done,
    output wire                             m_sync_tvalid,
    input  wire                             m_sync_tready,
    output wire [`STL_SYNC_W-1:0]           m_sync_tdata,
    input  wire                             s_sync_tvalid,
    output wire                             s_sync_tready,
    input  wire [`STL_SYNC_W-1:0]           s_sync_tdata,
    input  wire                             role_wr_valid,
    input  wire [1:0]                       role_wr_data,
    input  wire                             walk_req,
    input  wire [15:0]                      sync_hb,
    input  wire [15:0]                      sync_status_period,
    input  wire [15:0]                      sync_timeout,
    output wire [31:0]                      sync_status,
    output wire [31:0]                      sync_seq,
    output wire [31:0]                      sync_peer,
    output wire [`STL_SCNT*32-1:0]          scnt_flat,
    input  wire                             chg_valid,
    input  wire [`STL_SQ_LANES-1:0]         chg_mask,
    input  wire [BKT_W-1:0]                 chg_bkt_a,
    input  wire [BKT_W-1:0]                 chg_bkt_b,
    input  wire [`STL_STASH_W-1:0]          chg_stash,
    input  wire [`STL_SQ_LANES*`STL_SF_W-1:0] chg_state,
    input  wire                             chg_walk,
    input  wire                             chg_walk_first,
    input  wire                             chg_walk_last,
    input  wire [7:0]                       chg_walk_gen,
    output wire                             sop_valid,
    input  wire                             sop_ready,
    output wire [`STL_SOP_W-1:0]            sop_data,
    input  wire                             sop_done,
    input  wire                             sop_added,
    input  wire                             sop_removed,
    input  wire                             ecc_lost,
    output wire                             lookup_hold,
    output wire                             sync_active,
    output wire                             walk_start,
    output wire [7:0]                       walk_gen,
    output wire                             walk_abort,
    output wire                             walk_room,
    output wire                             walk_slot_room,
    output wire [1:0]                       scan_mode,
    input  wire                             walk_running,
    input  wire                             restamp_running,
    input  wire                             scan_grant,
    output wire                             ev_valid,
    input  wire                             ev_ready,
    output wire [`STL_EV_W-1:0]             ev_data,
    output wire [1:0]                       ev_lost
);

    // Decision latency of the default and layout builds
    localparam DRAIN_CLOCKS = 19;

    localparam SCNT        = `STL_SCNT;
    localparam SRX_DEPTH_W = `STL_SRX_DEPTH_W;

    // ------------------------------------------------------------------------
    // Geometry word
    // ------------------------------------------------------------------------
    localparam [31:0] SLOT_W_32 = SLOT_W;
    localparam [31:0] BKT_W_32  = BKT_W;
    localparam [31:0] POOL_W_32 = POOL_W;
    localparam [31:0] GEOM      = {`STL_SYNC_VERSION, POOL_W_32[3:0], 4'd0, BKT_W_32[3:0],
                                   4'd0, SLOT_W_32[3:0], 4'd0,
                                   (HAS_FTAB != 0), (HAS_ECC != 0),
                                   (HAS_WEIGHT != 0), (HAS_TREE != 0)};

    // ------------------------------------------------------------------------
    // Role register
    // ------------------------------------------------------------------------
    // A build without the flow table takes only ALONE
    reg  [1:0] role_reg;
    reg        role_refused_reg;

    wire role_allowed = (role_wr_data == `STL_ROLE_ALONE) ||
                        ((HAS_FTAB != 0) && (role_wr_data != 2'd3));
    wire role_write   = role_wr_valid && role_allowed;

    always @(posedge clk) begin
        if (rst) begin
            role_reg         <= `STL_ROLE_ALONE;
            role_refused_reg <= 1'b0;
        end else if (role_wr_valid) begin
            if (role_allowed) begin
                role_reg         <= role_wr_data;
                role_refused_reg <= 1'b0;
            end else begin
                role_refused_reg <= 1'b1;
            end
        end
    end

    wire is_active = (role_reg == `STL_ROLE_ACTIVE);

    // Change capture in the selector, open for the operations whose records
    // the queue takes, which are those written back while ACTIVE
    wire [1:0] role_next = role_write ? role_wr_data : role_reg;

    assign sync_active = (role_next == `STL_ROLE_ACTIVE);

    wire leaving = is_active && !sync_active;

    // ------------------------------------------------------------------------
    // Receiver
    // ------------------------------------------------------------------------
    wire                   rec_valid;
    wire [3:0]             rec_kind;
    wire [1:0]             rec_state;
    wire [15:0]            rec_seq;
    wire [7:0]             rec_gen;
    wire [31:0]            rec_geom;
    wire [`STL_SLOC_W-1:0] rec_loc;
    wire [`STL_SF_W-1:0]   rec_flow;
    wire                   rec_crc_ok;
    wire                   rec_kind_ok;
    wire                   rec_range_ok;
    wire                   rec_geom_ok;
    wire [1:0]             rx_in_flight;
    wire                   rx_room;

    stl_sync_rx #(
        .HAS_FTAB      (HAS_FTAB),
        .SLOT_W        (SLOT_W),
        .BKT_W         (BKT_W)
    ) u_rx (
        .clk           (clk),
        .rst           (rst),
        .init_done     (init_done),
        .room          (rx_room),
        .geom          (GEOM),
        .s_sync_tvalid (s_sync_tvalid),
        .s_sync_tready (s_sync_tready),
        .s_sync_tdata  (s_sync_tdata),
        .rec_valid     (rec_valid),
        .rec_kind      (rec_kind),
        .rec_state     (rec_state),
        .rec_seq       (rec_seq),
        .rec_gen       (rec_gen),
        .rec_geom      (rec_geom),
        .rec_loc       (rec_loc),
        .rec_flow      (rec_flow),
        .rec_crc_ok    (rec_crc_ok),
        .rec_kind_ok   (rec_kind_ok),
        .rec_range_ok  (rec_range_ok),
        .rec_geom_ok   (rec_geom_ok),
        .in_flight     (rx_in_flight)
    );

    // ------------------------------------------------------------------------
    // Protocol state machines
    // ------------------------------------------------------------------------
    wire [1:0]      active_state;
    wire [7:0]      active_gen;
    wire [1:0]      standby_state;
    wire [7:0]      standby_gen;
    wire [15:0]     standby_seq;
    wire            refused;
    wire [31:0]     peer_geom;
    wire            promoted;
    wire [1:0]      promo_state;
    wire            draining;
    wire            stalled;
    wire            sop_push;
    wire            sop_empty;
    wire            status_now;
    wire [SCNT-1:0] count_pulse;
    wire            rec_event;
    wire [3:0]      rec_event_cause;
    wire [15:0]     rec_event_seq;
    wire [1:0]      rec_event_state;
    wire [7:0]      rec_event_gen;
    wire            state_event;
    wire [3:0]      state_event_cause;
    wire [15:0]     state_event_seq;
    wire [3:0]      state_event_kind;
    wire [1:0]      event_role;
    wire [1:0]      event_state;
    wire [7:0]      event_gen;

    wire            drop;
    wire [`STL_SQ_DEPTH_W+3:0] drop_count;
    wire            end_loaded;
    wire            start_loaded;
    wire            sent;
    wire [15:0]     next_seq;
    wire [15:0]     last_sent_seq;

    stl_sync_proto #(
        .HAS_FTAB          (HAS_FTAB),
        .DRAIN_CLOCKS      (DRAIN_CLOCKS)
    ) u_proto (
        .clk               (clk),
        .rst               (rst),
        .role              (role_reg),
        .role_write        (role_write),
        .role_wr_valid     (role_wr_valid),
        .role_new          (role_wr_data),
        .walk_req          (walk_req),
        .sync_timeout      (sync_timeout),
        .rec_valid         (rec_valid),
        .rec_kind          (rec_kind),
        .rec_state         (rec_state),
        .rec_seq           (rec_seq),
        .rec_gen           (rec_gen),
        .rec_geom          (rec_geom),
        .rec_crc_ok        (rec_crc_ok),
        .rec_kind_ok       (rec_kind_ok),
        .rec_range_ok      (rec_range_ok),
        .rec_geom_ok       (rec_geom_ok),
        .drop              (drop),
        .end_loaded        (end_loaded),
        .next_seq          (next_seq),
        .last_sent_seq     (last_sent_seq),
        .ecc_lost          (ecc_lost),
        .sop_empty         (sop_empty),
        .restamp_running   (restamp_running),
        .walk_running      (walk_running),
        .walk_room         (walk_room),
        .scan_grant        (scan_grant),
        .sent              (sent),
        .active_state      (active_state),
        .active_gen        (active_gen),
        .standby_state     (standby_state),
        .standby_gen       (standby_gen),
        .standby_seq       (standby_seq),
        .refused           (refused),
        .peer_geom         (peer_geom),
        .promoted          (promoted),
        .promo_state       (promo_state),
        .draining          (draining),
        .stalled           (stalled),
        .sop_push          (sop_push),
        .status_now        (status_now),
        .lookup_hold       (lookup_hold),
        .scan_mode         (scan_mode),
        .walk_start        (walk_start),
        .walk_gen          (walk_gen),
        .walk_abort        (walk_abort),
        .count_pulse       (count_pulse),
        .rec_event         (rec_event),
        .rec_event_cause   (rec_event_cause),
        .rec_event_seq     (rec_event_seq),
        .rec_event_state   (rec_event_state),
        .rec_event_gen     (rec_event_gen),
        .state_event       (state_event),
        .state_event_cause (state_event_cause),
        .state_event_seq   (state_event_seq),
        .state_event_kind  (state_event_kind),
        .event_role        (event_role),
        .event_state       (event_state),
        .event_gen         (event_gen)
    );

    // ------------------------------------------------------------------------
    // Record queue, emitter and sync op FIFO
    // ------------------------------------------------------------------------
    generate
        if (HAS_FTAB != 0) begin : g_ftab
            wire                 head_valid;
            wire                 head_pop;
            wire [1:0]           head_item;
            wire [7:0]           head_gen;
            wire [95:0]          head_fields;
            wire [15:0]          head_crc;

            stl_sync_queue #(
                .BKT_W          (BKT_W)
            ) u_queue (
                .clk            (clk),
                .rst            (rst),
                .enable         (is_active),
                .flush          (!is_active),
                .chg_valid      (chg_valid),
                .chg_mask       (chg_mask),
                .chg_bkt_a      (chg_bkt_a),
                .chg_bkt_b      (chg_bkt_b),
                .chg_stash      (chg_stash),
                .chg_state      (chg_state),
                .chg_walk       (chg_walk),
                .chg_walk_first (chg_walk_first),
                .chg_walk_last  (chg_walk_last),
                .chg_walk_gen   (chg_walk_gen),
                .walk_active    (is_active && (active_state == `STL_SS_WALK)),
                .walk_gen       (active_gen),
                .drop           (drop),
                .drop_count     (drop_count),
                .walk_room      (walk_room),
                .walk_slot_room (walk_slot_room),
                .head_valid     (head_valid),
                .head_pop       (head_pop),
                .head_item      (head_item),
                .head_gen       (head_gen),
                .head_fields    (head_fields),
                .head_crc       (head_crc)
            );

            stl_sync_emit u_emit (
                .clk                (clk),
                .rst                (rst),
                .role               (role_reg),
                .leaving            (leaving),
                .geom               (GEOM),
                .sync_hb            (sync_hb),
                .sync_status_period (sync_status_period),
                .active_state       (active_state),
                .active_gen         (active_gen),
                .skip               (drop),
                .standby_state      (standby_state),
                .standby_gen        (standby_gen),
                .standby_seq        (standby_seq),
                .status_now         (status_now),
                .head_valid         (head_valid),
                .head_pop           (head_pop),
                .head_item          (head_item),
                .head_gen           (head_gen),
                .head_fields        (head_fields),
                .head_crc           (head_crc),
                .m_sync_tvalid      (m_sync_tvalid),
                .m_sync_tready      (m_sync_tready),
                .m_sync_tdata       (m_sync_tdata),
                .start_loaded       (start_loaded),
                .end_loaded         (end_loaded),
                .sent               (sent),
                .next_seq           (next_seq),
                .last_sent_seq      (last_sent_seq)
            );

            wire [SRX_DEPTH_W:0] sop_count;
            wire                 sop_in_ready;

            stl_fifo #(
                .WIDTH   (`STL_SOP_W),
                .DEPTH_W (SRX_DEPTH_W)
            ) u_sop_fifo (
                .clk     (clk),
                .rst     (rst),
                .s_valid (sop_push),
                .s_ready (sop_in_ready),
                .s_data  ({rec_flow, rec_loc}),
                .m_valid (sop_valid),
                .m_ready (sop_ready),
                .m_data  (sop_data),
                .count   (sop_count)
            );

            // Every record in the receiver can still become a sync op
            assign rx_room   = (sop_count + {{(SRX_DEPTH_W - 1){1'b0}}, rx_in_flight}) <
                               (1 << SRX_DEPTH_W);
            assign sop_empty = !sop_valid;

            wire unused_ftab = &{1'b0, sop_in_ready, start_loaded, sop_done};

        end else begin : g_no_ftab
            assign walk_room     = 1'b0;
            assign walk_slot_room = 1'b0;
            assign drop          = 1'b0;
            assign drop_count    = {(`STL_SQ_DEPTH_W + 4){1'b0}};
            assign m_sync_tvalid = 1'b0;
            assign m_sync_tdata  = {`STL_SYNC_W{1'b0}};
            assign start_loaded  = 1'b0;
            assign end_loaded    = 1'b0;
            assign sent          = 1'b0;
            assign next_seq      = 16'd0;
            assign last_sent_seq = 16'd0;
            assign sop_valid     = 1'b0;
            assign sop_data      = {`STL_SOP_W{1'b0}};
            assign sop_empty     = 1'b1;
            assign rx_room       = 1'b1;

            wire unused_ftab = &{1'b0, m_sync_tready, chg_valid, chg_mask, chg_bkt_a, chg_bkt_b,
                                 chg_stash, chg_state, chg_walk, chg_walk_first, chg_walk_last,
                                 chg_walk_gen, sop_ready, sop_done,
                                 sync_hb, sync_status_period, status_now, rec_loc, rec_flow,
                                 sop_push, rx_in_flight, start_loaded, leaving};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    // Increments are registered first, so each counter stage holds one add.
    // A flush of the queue can drop hundreds of records at once.
    localparam STEP_W = `STL_SQ_DEPTH_W + 4;

    reg  [SCNT*STEP_W-1:0] count_step_reg;
    reg  [SCNT*32-1:0]     count_reg;

    reg  [SCNT*STEP_W-1:0] count_step;
    integer                counter;

    always @(*) begin
        count_step = {(SCNT*STEP_W){1'b0}};
        for (counter = 0; counter < SCNT; counter = counter + 1) begin
            count_step[counter*STEP_W +: STEP_W] = {{(STEP_W - 1){1'b0}}, count_pulse[counter]};
        end
        count_step[`STL_SCNT_SENT*STEP_W +: STEP_W]    = {{(STEP_W - 1){1'b0}}, sent};
        count_step[`STL_SCNT_DROPPED*STEP_W +: STEP_W] = drop_count;
        count_step[`STL_SCNT_ADDED*STEP_W +: STEP_W]   = {{(STEP_W - 1){1'b0}}, sop_added};
        count_step[`STL_SCNT_REMOVED*STEP_W +: STEP_W] = {{(STEP_W - 1){1'b0}}, sop_removed};
    end

    always @(posedge clk) begin
        if (rst) begin
            count_step_reg <= {(SCNT*STEP_W){1'b0}};
        end else begin
            count_step_reg <= count_step;
        end
    end

    genvar index;
    generate
        for (index = 0; index < SCNT; index = index + 1) begin : g_count
            wire [STEP_W-1:0] step = count_step_reg[index*STEP_W +: STEP_W];
            wire [32:0]       sum  = {1'b0, count_reg[index*32 +: 32]} +
                                     {{(33 - STEP_W){1'b0}}, step};

            always @(posedge clk) begin
                if (rst) begin
                    count_reg[index*32 +: 32] <= 32'd0;
                end else if (step != {STEP_W{1'b0}}) begin
                    count_reg[index*32 +: 32] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
                end
            end
        end
    endgenerate

    assign scnt_flat = count_reg;

    // ------------------------------------------------------------------------
    // Status words
    // ------------------------------------------------------------------------
    wire [1:0] shown_state = (role_reg == `STL_ROLE_ACTIVE)  ? active_state :
                             (role_reg == `STL_ROLE_STANDBY) ? standby_state : `STL_SS_OUT;
    wire [7:0] shown_gen   = (role_reg == `STL_ROLE_STANDBY) ? standby_gen : active_gen;

    reg [31:0] status_word;

    always @(*) begin
        status_word                        = 32'd0;
        status_word[`STL_SST_ROLE]         = role_reg;
        status_word[`STL_SST_STATE]        = shown_state;
        status_word[`STL_SST_GEN]          = shown_gen;
        status_word[`STL_SST_PROMO_STATE]  = promo_state;
        status_word[`STL_SST_PROMOTED]     = promoted;
        status_word[`STL_SST_REFUSED]      = refused;
        status_word[`STL_SST_WALKING]      = is_active && (active_state == `STL_SS_WALK);
        status_word[`STL_SST_DRAINING]     = draining;
        status_word[`STL_SST_ROLE_REFUSED] = role_refused_reg;
        status_word[`STL_SST_STALLED]      = stalled;
    end

    assign sync_status = status_word;
    assign sync_seq    = {standby_seq, last_sent_seq};
    assign sync_peer   = peer_geom;

    // ------------------------------------------------------------------------
    // Event source
    // ------------------------------------------------------------------------
    // Up to two events a clock, the discarded record's first. An event that
    // finds the FIFO full is dropped here and reported to the output unit,
    // which counts it with its own drops.
    localparam EVQ_DEPTH_W = 2;
    localparam EVQ_DEPTH   = 1 << EVQ_DEPTH_W;
    localparam EVQ_W       = 36;

    reg              ev_in0_reg;
    reg              ev_in1_reg;
    reg  [EVQ_W-1:0] ev_in0_data_reg;
    reg  [EVQ_W-1:0] ev_in1_data_reg;

    // {kind, seq, gen, state, role, cause}
    wire [EVQ_W-1:0] rec_event_word   = {rec_kind, rec_event_seq, rec_event_gen, rec_event_state,
                                         event_role, rec_event_cause};
    wire [EVQ_W-1:0] state_event_word = {state_event_kind, state_event_seq, event_gen,
                                         event_state, event_role, state_event_cause};

    always @(posedge clk) begin
        if (rst) begin
            ev_in0_reg <= 1'b0;
            ev_in1_reg <= 1'b0;
        end else begin
            ev_in0_reg <= rec_event;
            ev_in1_reg <= state_event;
        end
    end

    always @(posedge clk) begin
        if (rec_event) begin
            ev_in0_data_reg <= rec_event_word;
        end
        if (state_event) begin
            ev_in1_data_reg <= state_event_word;
        end
    end

    reg  [EVQ_W-1:0]     evq_mem [0:EVQ_DEPTH-1];
    reg  [EVQ_DEPTH_W:0] evq_wr_reg;
    reg  [EVQ_DEPTH_W:0] evq_rd_reg;

    wire [EVQ_DEPTH_W:0] evq_count = evq_wr_reg - evq_rd_reg;
    wire                 evq_pop   = ev_ready && (evq_count != {(EVQ_DEPTH_W + 1){1'b0}});
    wire                 evq_room1 = (evq_count < EVQ_DEPTH);
    wire                 evq_room2 = (evq_count < EVQ_DEPTH - 1);

    wire                 first_in  = ev_in0_reg || ev_in1_reg;
    wire [EVQ_W-1:0]     first_word = ev_in0_reg ? ev_in0_data_reg : ev_in1_data_reg;
    wire                 put_first  = first_in && evq_room1;
    wire                 put_second = ev_in0_reg && ev_in1_reg && evq_room2;

    wire                 lose_first  = first_in && !evq_room1;
    wire                 lose_second = ev_in0_reg && ev_in1_reg && !evq_room2;

    wire [EVQ_DEPTH_W-1:0] put_slot0 = evq_wr_reg[EVQ_DEPTH_W-1:0];
    wire [EVQ_DEPTH_W-1:0] put_slot1 = put_slot0 + 1'b1;

    always @(posedge clk) begin
        if (put_first) begin
            evq_mem[put_slot0] <= first_word;
        end
        if (put_second) begin
            evq_mem[put_slot1] <= ev_in1_data_reg;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            evq_wr_reg <= {(EVQ_DEPTH_W + 1){1'b0}};
            evq_rd_reg <= {(EVQ_DEPTH_W + 1){1'b0}};
        end else begin
            evq_wr_reg <= evq_wr_reg + {{EVQ_DEPTH_W{1'b0}}, put_first} +
                          {{EVQ_DEPTH_W{1'b0}}, put_second};
            if (evq_pop) begin
                evq_rd_reg <= evq_rd_reg + 1'b1;
            end
        end
    end

    wire [EVQ_W-1:0] evq_head = evq_mem[evq_rd_reg[EVQ_DEPTH_W-1:0]];

    // Lost events
    reg [1:0] ev_lost_reg;

    always @(posedge clk) begin
        if (rst) begin
            ev_lost_reg <= 2'd0;
        end else begin
            ev_lost_reg <= {1'b0, lose_first} + {1'b0, lose_second};
        end
    end

    assign ev_lost = ev_lost_reg;

    reg [`STL_EV_W-1:0] event_word;

    always @(*) begin
        event_word                     = {`STL_EV_W{1'b0}};
        event_word[`STL_EV_TYPE]       = `STL_EVT_SYNC;
        event_word[`STL_EV_SYNC_CAUSE] = evq_head[3:0];
        event_word[`STL_EV_SYNC_ROLE]  = evq_head[5:4];
        event_word[`STL_EV_SYNC_STATE] = evq_head[7:6];
        event_word[`STL_EV_SYNC_GEN]   = evq_head[15:8];
        event_word[`STL_EV_SYNC_SEQ]   = evq_head[31:16];
        event_word[`STL_EV_SYNC_KIND]  = evq_head[35:32];
    end

    assign ev_valid = !rst && (evq_count != {(EVQ_DEPTH_W + 1){1'b0}});
    assign ev_data  = event_word;

endmodule
