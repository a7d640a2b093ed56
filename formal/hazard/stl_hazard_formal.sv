// ============================================================================
// stl_hazard_formal.sv : proof harness of the flow table merge
// ============================================================================
`include "stl_defs.vh"

module stl_hazard_formal (
    input  wire                   clk,
    input  wire                   rst,

    // Operation offered at L2
    input  wire                   op_valid,
    input  wire                   op_scan,
    input  wire [3:0]             op_key,
    input  wire                   op_fin,
    input  wire                   op_rst,
    input  wire                   op_syn,
    input  wire                   op_pvalid,
    input  wire                   op_parity,
    input  wire [1:0]             op_base,
    input  wire [1:0]             op_size_log,
    input  wire                   op_upcnt,
    input  wire [1:0]             op_gap,
    input  wire [2:0]             scan_index,

    // Bucket of each key, chosen in reset and held
    input  wire [15:0]            hash_free_a,
    input  wire [15:0]            hash_free_b,

    // Sampler result at L14
    input  wire [1:0]             sel_code,
    input  wire [1:0]             sel_slot,

    // Configuration
    input  wire [3:0]             keep_map0,
    input  wire [3:0]             keep_map1,
    input  wire [`STL_TICK_W-1:0] tick_free,
    input  wire                   tick_step,
    input  wire [`STL_FTICK_W-1:0] ftick_free,
    input  wire [1:0]             ftick_step,
    input  wire [`STL_TICK_W-1:0] idle_free,
    input  wire [`STL_TICK_W-1:0] close_free,

    // Gap of a window task, chosen in reset and held
    input  wire [5:0]             gap_free
);

    localparam SLOT_W  = 2;
    localparam POOL_W  = 1;
    localparam BKT_W   = 3;
    localparam HAS_ECC = 0;
    localparam ENT_W   = `STL_ENT_W;
    localparam ROW_W   = 4 * ENT_W;
    localparam WAYS    = `STL_LOC_WAYS;
    localparam LOCS    = `STL_LOC_N;
    localparam CTX_W   = `STL_CTX_W;
    localparam SAMPLER = 8;

    // ------------------------------------------------------------------------
    // Reset in the first clock only
    // ------------------------------------------------------------------------
    reg started = 1'b0;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    always @(*) begin
        assume (rst == !started);
    end

    // ------------------------------------------------------------------------
    // Held choices, timeouts and ticks
    // ------------------------------------------------------------------------
    // The flowlet tick may move by up to three in a clock, so that a short
    // flowlet tick period meets the lookups in flight.
    reg [15:0]             hash_a;
    reg [15:0]             hash_b;
    reg [`STL_TICK_W-1:0]  idle_timeout;
    reg [`STL_TICK_W-1:0]  close_timeout;
    reg [`STL_TICK_W-1:0]  tick;
    reg [`STL_FTICK_W-1:0] ftick;

    always @(posedge clk) begin
        if (rst) begin
            hash_a        <= hash_free_a;
            hash_b        <= hash_free_b;
            idle_timeout  <= idle_free;
            close_timeout <= close_free;
            tick          <= tick_free;
            ftick         <= ftick_free;
        end else begin
            tick          <= tick + {{(`STL_TICK_W-1){1'b0}}, tick_step};
            ftick         <= ftick + {{(`STL_FTICK_W-2){1'b0}}, ftick_step};
        end
    end

    // ------------------------------------------------------------------------
    // Operation context
    // ------------------------------------------------------------------------
    wire              ftab_init_done;
    reg  [CTX_W-1:0]  op_ctx;

    always @(*) begin
        op_ctx = {CTX_W{1'b0}};
        op_ctx[`STL_CTX_SCAN]  = op_scan;
        op_ctx[`STL_CTX_TICK]  = tick;
        op_ctx[`STL_CTX_FTICK] = ftick;
        if (op_scan) begin
            op_ctx[`STL_CTX_BKT_A] = {10'd0, scan_index};
            op_ctx[`STL_CTX_BKT_B] = {10'd0, scan_index};
        end else begin
            op_ctx[`STL_CTX_FIN]      = op_fin;
            op_ctx[`STL_CTX_RST]      = op_rst;
            op_ctx[`STL_CTX_SYN]      = op_syn;
            op_ctx[`STL_CTX_EPOCH]    = {7'd0, op_parity};
            op_ctx[`STL_CTX_PVALID]   = op_pvalid;
            op_ctx[`STL_CTX_BASE]     = {10'd0, op_base};
            op_ctx[`STL_CTX_SIZE_LOG] = {2'd0, op_size_log};
            op_ctx[`STL_CTX_UPCNT]    = {12'd0, op_upcnt};
            op_ctx[`STL_CTX_GAP]      = {6'd0, op_gap};
            op_ctx[`STL_CTX_FP]       = {op_key, 56'd0, op_key};
            op_ctx[`STL_CTX_BKT_A]    = {12'd0, hash_a[op_key]};
            op_ctx[`STL_CTX_BKT_B]    = {12'd0, hash_b[op_key]};
        end
    end

    // Sixteen keys hash to rows 0 and 1 only, so that they share buckets
    // early. A key is placed at both ends of the fingerprint to catch a
    // compare that drops either end. Scan ops walk all eight rows and so
    // every stash entry.
    wire accept = op_valid && ftab_init_done;

    // A window task accepts three operations, on the first clock after the
    // sweep, HAZARD_LEAD clocks later and a gap after the second. The second
    // can undo what the first wrote, and the third reads while that write is
    // in flight. A lead of twelve or more lets the second hit the first's
    // entry early and keep its member without a selection.
    //
    // The gap is chosen in reset from HAZARD_GAP to HAZARD_GAP_MAX and held,
    // so one task checks every gap of the range. The solver then shares the
    // steps that the gaps have in common instead of repeating them per gap.
`ifndef HAZARD_LEAD
`define HAZARD_LEAD 1
`endif

`ifdef HAZARD_GAP
`ifndef HAZARD_GAP_MAX
`define HAZARD_GAP_MAX `HAZARD_GAP
`endif
    reg [5:0] step;
    reg [5:0] gap;

    always @(posedge clk) begin
        if (rst) begin
            step <= 6'd1;
            gap  <= gap_free;
        end else if (step != 6'h3F) begin
            step <= step + 6'd1;
        end
    end

    always @(*) begin
        assume (gap >= `HAZARD_GAP && gap <= `HAZARD_GAP_MAX);
        assume (op_valid == (step == 6'd9 || step == 6'd9 + `HAZARD_LEAD ||
                             step == 6'd9 + `HAZARD_LEAD + gap));
    end
`endif

    // Pool ranges are aligned and lie inside the four slots
    always @(*) begin
        assume (op_size_log <= 2'd2);
        assume ((op_base & ((2'd1 << op_size_log) - 2'd1)) == 2'd0);
        if (!ftab_init_done) begin
            assume (!op_valid);
        end
    end

    // ------------------------------------------------------------------------
    // Flow table, sampler stand-in and selector
    // ------------------------------------------------------------------------
    wire                                      ftab_valid;
    wire [CTX_W-1:0]                          ftab_ctx;
    wire                                      ftab_need_sel;
    wire [`STL_LOC_WAYS*ENT_W-1:0]            view_way_data;
    wire [`STL_LOC_WAYS-1:0]                  view_way_hit;
    wire [`STL_LOC_WAYS-1:0]                  view_way_corr;
    wire [`STL_LOC_WAYS-1:0]                  view_way_lost;
    wire [`STL_LOC_WAYS-1:0]                  view_way_stored;
    wire [`STL_LOC_WAYS*`STL_ENT_CHECK_W-1:0] view_way_syndrome;
    wire [1:0]                                view_key_eq;
    wire [1:0]                                view_bkt_a_eq;
    wire [1:0]                                view_bkt_b_eq;
    wire [`STL_STASH*ENT_W-1:0]               view_stash;
    wire                                      view_inject_corr;
    wire                                      view_inject_lost;
    wire                                      view_inject_stored;
    wire [`STL_ENT_CHECK_W-1:0]               view_inject_syndrome;
    wire [BKT_W-1:0]                          wb_bkt_a;
    wire [BKT_W-1:0]                          wb_bkt_b;
    wire [LOCS-1:0]                           wb_new;
    wire [ENT_W-1:0]                          wb_entry;
    wire                                      wb_new_flow;
    wire [LOCS-1:0]                           wb_inv;
    wire [WAYS-1:0]                           wb_scrub;
    wire [WAYS*ENT_W-1:0]                     wb_scrub_data;
    wire                                      wb_ecc_valid;
    wire [`STL_EV_W-1:0]                      wb_ecc_data;
    wire [3:0]                                wb_ecc_corr;
    wire                                      wb_restamp;
    wire                                      ftab_ev_valid;
    wire [`STL_EV_W-1:0]                      ftab_ev_data;
    wire [3:0]                                ftab_ecc_corr_count;
    wire                                      ecc_inject_done;

    stl_ftab #(
        .HAS_ECC (HAS_ECC),
        .SLOT_W  (SLOT_W),
        .POOL_W  (POOL_W),
        .BKT_W   (BKT_W)
    ) u_ftab (
        .clk               (clk),
        .rst               (rst),
        .ftab_init_done    (ftab_init_done),
        .in_valid          (accept),
        .in_ram_valid      ({`STL_LOC_WAYS{accept}}),
        .in_ctx            (op_ctx),
        .keep_map0         (keep_map0),
        .keep_map1         (keep_map1),
        .ecc_inject_arm    (1'b0),
        .ecc_inject_bit_a  (7'd0),
        .ecc_inject_bit_b  (7'd0),
        .ecc_inject_double (1'b0),
        .ecc_inject_done   (ecc_inject_done),
        .ev_valid          (ftab_ev_valid),
        .ev_data           (ftab_ev_data),
        .ecc_corr_count    (ftab_ecc_corr_count),
        .view_way_data     (view_way_data),
        .view_way_hit      (view_way_hit),
        .view_way_corr     (view_way_corr),
        .view_way_lost     (view_way_lost),
        .view_way_stored   (view_way_stored),
        .view_way_syndrome (view_way_syndrome),
        .view_key_eq       (view_key_eq),
        .view_bkt_a_eq     (view_bkt_a_eq),
        .view_bkt_b_eq     (view_bkt_b_eq),
        .view_stash        (view_stash),
        .view_inject_corr  (view_inject_corr),
        .view_inject_lost  (view_inject_lost),
        .view_inject_stored (view_inject_stored),
        .view_inject_syndrome (view_inject_syndrome),
        .wb_bkt_a          (wb_bkt_a),
        .wb_bkt_b          (wb_bkt_b),
        .wb_new            (wb_new),
        .wb_entry          (wb_entry),
        .wb_new_flow       (wb_new_flow),
        .wb_inv            (wb_inv),
        .wb_scrub          (wb_scrub),
        .wb_scrub_data     (wb_scrub_data),
        .wb_ecc_valid      (wb_ecc_valid),
        .wb_ecc_data       (wb_ecc_data),
        .wb_ecc_corr       (wb_ecc_corr),
        .wb_restamp        (wb_restamp),
        .out_valid         (ftab_valid),
        .out_ctx           (ftab_ctx),
        .out_need_sel      (ftab_need_sel)
    );

    // The sampler only delays the operation by eight clocks here. Its result
    // is left free, since the table must be right for any member it picks.
    reg              sampler_valid [1:SAMPLER];
    reg              sampler_need  [1:SAMPLER];
    reg  [CTX_W-1:0] sampler_ctx   [1:SAMPLER];
    integer          stage;

    always @(posedge clk) begin
        if (rst) begin
            for (stage = 1; stage <= SAMPLER; stage = stage + 1) begin
                sampler_valid[stage] <= 1'b0;
                sampler_need[stage]  <= 1'b0;
            end
        end else begin
            sampler_valid[1] <= ftab_valid;
            sampler_need[1]  <= ftab_valid && ftab_need_sel;
            for (stage = 2; stage <= SAMPLER; stage = stage + 1) begin
                sampler_valid[stage] <= sampler_valid[stage-1];
                sampler_need[stage]  <= sampler_valid[stage-1] && sampler_need[stage-1];
            end
        end
        if (ftab_valid) begin
            sampler_ctx[1] <= ftab_ctx;
        end
        for (stage = 2; stage <= SAMPLER; stage = stage + 1) begin
            if (sampler_valid[stage-1]) begin
                sampler_ctx[stage] <= sampler_ctx[stage-1];
            end
        end
    end

    wire              sel_valid  = sampler_valid[SAMPLER];
    wire [CTX_W-1:0]  sel_ctx    = sampler_ctx[SAMPLER];
    wire              sel_need   = sampler_need[SAMPLER];
    wire              sel_parity = (sel_ctx[`STL_CTX_EPOCH] & 8'd1) != 8'd0;
    wire [2:0]        sel_status = (sel_code == 2'd0) ? `STL_STS_P2C :
                                   (sel_code == 2'd1) ? `STL_STS_ROOT :
                                   (sel_code == 2'd2) ? `STL_STS_FALLBACK : `STL_STS_EMPTY;

    // The sampler only picks members that are up, and so kept, in the epoch
    always @(*) begin
        if (sel_valid && sel_status != `STL_STS_EMPTY) begin
            assume (sel_parity ? keep_map1[sel_slot] : keep_map0[sel_slot]);
        end
    end

    wire                   dec_valid;
    wire [`STL_DEC_W-1:0]  dec_data;
    wire                   ev_valid;
    wire [`STL_EV_W-1:0]   ev_data;
    wire                   pend_inc_valid;
    wire [SLOT_W-1:0]      pend_inc_slot;
    wire                   cnt_valid;
    wire [POOL_W-1:0]      cnt_pool;
    wire [SLOT_W-1:0]      cnt_slot;
    wire [`STL_CF_W-1:0]   cnt_flags;
    wire                   gcnt_inserted;
    wire [3:0]             gcnt_aged;
    wire [3:0]             gcnt_closed;
    wire                   gcnt_reset;
    wire                   gcnt_evicted;
    wire [3:0]             gcnt_ecc_lost;
    wire [3:0]             gcnt_purged;
    wire                   gcnt_scan;

    stl_sel #(
        .HAS_TREE   (1),
        .HAS_WEIGHT (1),
        .HAS_ECC    (HAS_ECC),
        .HAS_FTAB   (1),
        .SLOT_W     (SLOT_W),
        .POOL_W     (POOL_W),
        .BKT_W      (BKT_W)
    ) u_sel (
        .clk               (clk),
        .rst               (rst),
        .in_valid          (sel_valid),
        .in_valid_copy     ({`STL_VIEW_COPIES{sel_valid}}),
        .in_ctx            (sel_ctx),
        .in_need_sel       (sel_need),
        .in_sel_status     (sel_status),
        .in_sel_slot       (sel_slot),
        .keep_map0         (keep_map0),
        .keep_map1         (keep_map1),
        .idle_timeout      (idle_timeout),
        .close_timeout     (close_timeout),
        .view_way_data     (view_way_data),
        .view_way_hit      (view_way_hit),
        .view_way_corr     (view_way_corr),
        .view_way_lost     (view_way_lost),
        .view_way_stored   (view_way_stored),
        .view_way_syndrome (view_way_syndrome),
        .view_key_eq       (view_key_eq),
        .view_bkt_a_eq     (view_bkt_a_eq),
        .view_bkt_b_eq     (view_bkt_b_eq),
        .view_stash        (view_stash),
        .view_inject_corr  (view_inject_corr),
        .view_inject_lost  (view_inject_lost),
        .view_inject_stored (view_inject_stored),
        .view_inject_syndrome (view_inject_syndrome),
        .wb_bkt_a          (wb_bkt_a),
        .wb_bkt_b          (wb_bkt_b),
        .wb_new            (wb_new),
        .wb_entry          (wb_entry),
        .wb_new_flow       (wb_new_flow),
        .wb_inv            (wb_inv),
        .wb_scrub          (wb_scrub),
        .wb_scrub_data     (wb_scrub_data),
        .wb_ecc_valid      (wb_ecc_valid),
        .wb_ecc_data       (wb_ecc_data),
        .wb_ecc_corr       (wb_ecc_corr),
        .wb_restamp        (wb_restamp),
        .dec_valid         (dec_valid),
        .dec_data          (dec_data),
        .ev_valid          (ev_valid),
        .ev_data           (ev_data),
        .pend_inc_valid    (pend_inc_valid),
        .pend_inc_slot     (pend_inc_slot),
        .cnt_valid         (cnt_valid),
        .cnt_pool          (cnt_pool),
        .cnt_slot          (cnt_slot),
        .cnt_flags         (cnt_flags),
        .gcnt_inserted     (gcnt_inserted),
        .gcnt_aged         (gcnt_aged),
        .gcnt_closed       (gcnt_closed),
        .gcnt_reset        (gcnt_reset),
        .gcnt_evicted      (gcnt_evicted),
        .gcnt_ecc_lost     (gcnt_ecc_lost),
        .gcnt_purged       (gcnt_purged),
        .gcnt_scan         (gcnt_scan),
        .sync_active       (1'b0)
    );

    // ------------------------------------------------------------------------
    // Member states move only between the lookups of their copy
    // ------------------------------------------------------------------------
    // Lookups are tracked from L2 to L16, where the last write still carries
    // the keep bits of its member.
    localparam FLIGHT = 15;

    reg  [FLIGHT-1:0] flight_lookup;
    reg  [FLIGHT-1:0] flight_parity;
    reg  [3:0]        keep_prev0;
    reg  [3:0]        keep_prev1;
    reg               busy_prev0;
    reg               busy_prev1;
    wire              in_lookup = accept && !op_scan;
    wire              busy0 = (in_lookup && !op_parity) || |(flight_lookup & ~flight_parity);
    wire              busy1 = (in_lookup && op_parity) || |(flight_lookup & flight_parity);

    always @(posedge clk) begin
        if (rst) begin
            flight_lookup <= {FLIGHT{1'b0}};
            busy_prev0    <= 1'b0;
            busy_prev1    <= 1'b0;
        end else begin
            flight_lookup <= {flight_lookup[FLIGHT-2:0], in_lookup};
            busy_prev0    <= busy0;
            busy_prev1    <= busy1;
        end
        flight_parity <= {flight_parity[FLIGHT-2:0], op_parity};
        keep_prev0    <= keep_map0;
        keep_prev1    <= keep_map1;
    end

    always @(*) begin
        if (started && !rst) begin
            if (keep_map0 != keep_prev0) begin
                assume (!busy0 && !busy_prev0);
            end
            if (keep_map1 != keep_prev1) begin
                assume (!busy1 && !busy_prev1);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Sequential reference
    // ------------------------------------------------------------------------
    wire                        exp_valid;
    wire [CTX_W-1:0]            exp_ctx;
    wire                        exp_need;
    wire                        exp_select;
    wire                        exp_hit;
    wire [`STL_SLOT_MAX_W-1:0]  exp_member;
    wire [2:0]                  exp_status;
    wire                        exp_rehome;
    wire                        exp_insert;
    wire                        exp_delete;
    wire                        exp_closing;
    wire                        exp_flowlet;
    wire [LOCS-1:0]             exp_new;
    wire [ENT_W-1:0]            exp_entry;
    wire [LOCS-1:0]             exp_inv;
    wire [WAYS*ENT_W-1:0]       exp_ways;

    stl_hazard_ref #(
        .SLOT_W (SLOT_W),
        .BKT_W  (BKT_W)
    ) u_ref (
        .clk           (clk),
        .rst           (rst),
        .in_valid      (sel_valid),
        .in_ctx        (sel_ctx),
        .in_need_sel   (sel_need),
        .in_sel_status (sel_status),
        .in_sel_slot   (sel_slot),
        .keep_map0     (keep_map0),
        .keep_map1     (keep_map1),
        .idle_timeout  (idle_timeout),
        .close_timeout (close_timeout),
        .inject_lost   (view_inject_lost),
        .lost_stored   (view_way_lost & view_way_stored),
        .exp_valid     (exp_valid),
        .exp_ctx       (exp_ctx),
        .exp_need      (exp_need),
        .exp_select    (exp_select),
        .exp_hit       (exp_hit),
        .exp_member    (exp_member),
        .exp_status    (exp_status),
        .exp_rehome    (exp_rehome),
        .exp_insert    (exp_insert),
        .exp_delete    (exp_delete),
        .exp_closing   (exp_closing),
        .exp_flowlet   (exp_flowlet),
        .exp_new       (exp_new),
        .exp_entry     (exp_entry),
        .exp_inv       (exp_inv),
        .exp_ways      (exp_ways)
    );

    wire exp_lookup    = exp_valid && !exp_ctx[`STL_CTX_SCAN];
    wire decision_same = dec_data[`STL_DEC_HIT]     == exp_hit &&
                         dec_data[`STL_DEC_MEMBER]  == exp_member &&
                         dec_data[`STL_DEC_STATUS]  == exp_status &&
                         dec_data[`STL_DEC_REHOME]  == exp_rehome &&
                         dec_data[`STL_DEC_INSERT]  == exp_insert &&
                         dec_data[`STL_DEC_DELETE]  == exp_delete &&
                         dec_data[`STL_DEC_CLOSING] == exp_closing &&
                         dec_data[`STL_DEC_FLOWLET] == exp_flowlet;

    reg     scrub_same;
    integer way;

    always @(*) begin
        scrub_same = 1'b1;
        for (way = 0; way < WAYS; way = way + 1) begin
            if (wb_scrub[way] && wb_scrub_data[way*ENT_W +: ENT_W] != exp_ways[way*ENT_W +: ENT_W]) begin
                scrub_same = 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Shadow of the way RAMs
    // ------------------------------------------------------------------------
    reg [ROW_W-1:0] shadow_a [0:(1<<BKT_W)-1];
    reg [ROW_W-1:0] shadow_b [0:(1<<BKT_W)-1];
    integer         bucket;

    always @(posedge clk) begin
        if (rst) begin
            for (bucket = 0; bucket < (1 << BKT_W); bucket = bucket + 1) begin
                shadow_a[bucket] <= {ROW_W{1'b0}};
                shadow_b[bucket] <= {ROW_W{1'b0}};
            end
        end else begin
            for (way = 0; way < 4; way = way + 1) begin
                if (wb_new[way]) begin
                    shadow_a[wb_bkt_a][way*ENT_W +: ENT_W] <= wb_entry;
                end else if (wb_inv[way]) begin
                    shadow_a[wb_bkt_a][way*ENT_W +: ENT_W] <= {ENT_W{1'b0}};
                end
                if (wb_new[4+way]) begin
                    shadow_b[wb_bkt_b][way*ENT_W +: ENT_W] <= wb_entry;
                end else if (wb_inv[4+way]) begin
                    shadow_b[wb_bkt_b][way*ENT_W +: ENT_W] <= {ENT_W{1'b0}};
                end
            end
        end
    end

    reg [LOCS*ENT_W-1:0] held;
    reg                  duplicate;
    integer              loc;

    always @(*) begin
        held      = {view_stash, shadow_b[wb_bkt_b], shadow_a[wb_bkt_a]};
        duplicate = 1'b0;
        for (loc = 0; loc < LOCS; loc = loc + 1) begin
            if (!wb_new[loc] && !wb_inv[loc] &&
                held[loc*ENT_W + `STL_ENT_VALID] &&
                held[loc*ENT_W + `STL_ENT_FP_LSB +: `STL_FP_W] == wb_entry[`STL_ENT_FP]) begin
                duplicate = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Last flow given a new member
    // ------------------------------------------------------------------------
    reg                        last_new;
    reg [`STL_FP_W-1:0]        last_fp;
    reg [`STL_SLOT_MAX_W-1:0]  last_member;

    // A new flow stored with an injected double error is meant to be lost
    // and is not followed.
    always @(posedge clk) begin
        if (rst) begin
            last_new <= 1'b0;
        end else if (exp_valid) begin
            last_new <= dec_valid && !dec_data[`STL_DEC_DELETE] &&
                        (dec_data[`STL_DEC_INSERT] || dec_data[`STL_DEC_REHOME] ||
                         dec_data[`STL_DEC_FLOWLET]) &&
                        !view_inject_lost;
        end
        if (exp_valid) begin
            last_fp     <= exp_ctx[`STL_CTX_FP];
            last_member <= dec_data[`STL_DEC_MEMBER];
        end
    end

    wire last_usable = exp_ctx[`STL_CTX_PVALID] &&
                       ((last_member ^ exp_ctx[`STL_CTX_BASE]) >> exp_ctx[`STL_CTX_SIZE_LOG]) == 12'd0 &&
                       (((exp_ctx[`STL_CTX_EPOCH] & 8'd1) != 8'd0) ?
                        keep_map1[last_member[SLOT_W-1:0]] : keep_map0[last_member[SLOT_W-1:0]]);
    wire same_flow   = dec_valid && last_new && exp_ctx[`STL_CTX_FP] == last_fp;

    // ------------------------------------------------------------------------
    // Properties
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && !rst) begin
            decision_matches_reference: assert (dec_valid == exp_lookup && (!dec_valid || decision_same));
            writes_match_reference: assert (wb_new == exp_new && wb_inv == exp_inv &&
                                            (wb_new == {LOCS{1'b0}} || wb_entry == exp_entry));
            scrub_matches_reference: assert (!exp_valid || scrub_same);
            selection_ready: assert (!(exp_lookup && exp_select) || exp_need);
            one_key_one_entry: assert (wb_new == {LOCS{1'b0}} || !duplicate);
            same_flow_same_member: assert (!(same_flow && last_usable) || dec_data[`STL_DEC_FLOWLET] ||
                                           (dec_data[`STL_DEC_HIT] && dec_data[`STL_DEC_MEMBER] == last_member));
        end
    end

    // ------------------------------------------------------------------------
    // Witnesses
    // ------------------------------------------------------------------------
    reg [4:0]       distance;
    reg             new_flow_seen;
    reg [BKT_W-1:0] last_bkt_a;

    // Clocks from the decision of the last new flow to the next decision
    always @(posedge clk) begin
        if (rst) begin
            distance      <= 5'd0;
            new_flow_seen <= 1'b0;
        end else if (exp_valid) begin
            distance      <= 5'd1;
            new_flow_seen <= exp_insert || exp_rehome;
            last_bkt_a    <= wb_bkt_a;
        end else if (distance != 5'h1F) begin
            distance      <= distance + 5'd1;
        end
    end

    // A window task can only reach the window witness
`ifdef HAZARD_GAP
    always @(posedge clk) begin
        if (started && !rst) begin
            hit_across_window: cover (same_flow && distance == gap && dec_data[`STL_DEC_HIT]);
        end
    end
`else
    always @(posedge clk) begin
        if (started && !rst) begin
            hit_next_clock: cover (same_flow && distance == 5'd1 && dec_data[`STL_DEC_HIT]);
            hit_after_gap: cover (same_flow && distance == 5'd6 && dec_data[`STL_DEC_HIT]);
            rehome_after_hit: cover (exp_lookup && exp_rehome && new_flow_seen && distance == 5'd1);
            shared_bucket_inserts: cover (exp_insert && new_flow_seen && distance == 5'd1 &&
                                          wb_bkt_a == last_bkt_a);
            scan_deletes: cover (exp_valid && exp_ctx[`STL_CTX_SCAN] && exp_inv != {LOCS{1'b0}});
            stash_written: cover (exp_new[LOCS-1:WAYS] != 8'd0);
            flowlet_started: cover (dec_valid && dec_data[`STL_DEC_FLOWLET]);
            flowlet_after_hit: cover (same_flow && distance == 5'd1 && dec_data[`STL_DEC_FLOWLET]);
        end
    end
`endif

endmodule
