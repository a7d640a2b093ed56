// ============================================================================
// stl_hazard_ref.sv : sequential flow table reference for the hazard checks
// ============================================================================
`include "stl_defs.vh"

module stl_hazard_ref #(
    parameter SLOT_W = `STL_DEF_SLOT_W,
    parameter BKT_W  = `STL_DEF_BKT_W
) (
    input  logic                                clk,
    input  logic                                rst,

    // Operation entering the selector (L14)
    input  logic                                in_valid,
    input  logic [`STL_CTX_W-1:0]               in_ctx,
    input  logic                                in_need_sel,
    input  logic [2:0]                          in_sel_status,
    input  logic [SLOT_W-1:0]                   in_sel_slot,

    // Configuration as the operation decides (L15)
    input  logic [(1<<SLOT_W)-1:0]              keep_map0,
    input  logic [(1<<SLOT_W)-1:0]              keep_map1,
    input  logic [`STL_TICK_W-1:0]              idle_timeout,
    input  logic [`STL_TICK_W-1:0]              close_timeout,
    input  logic                                inject_lost,
    input  logic [`STL_LOC_WAYS-1:0]            lost_stored,

    // Expected outcome, aligned with the selector outputs (L16)
    output logic                                exp_valid,
    output logic [`STL_CTX_W-1:0]               exp_ctx,
    output logic                                exp_need,
    output logic                                exp_select,
    output logic                                exp_hit,
    output logic [`STL_SLOT_MAX_W-1:0]          exp_member,
    output logic [2:0]                          exp_status,
    output logic                                exp_rehome,
    output logic                                exp_insert,
    output logic                                exp_delete,
    output logic                                exp_closing,
    output logic                                exp_flowlet,
    output logic [`STL_LOC_N-1:0]               exp_new,
    output logic [`STL_ENT_W-1:0]               exp_entry,
    output logic [`STL_LOC_N-1:0]               exp_inv,
    output logic [`STL_LOC_WAYS*`STL_ENT_W-1:0] exp_ways,
    output logic [`STL_SQ_LANES-1:0]            exp_chg_mask,
    output logic [`STL_STASH_W-1:0]             exp_chg_stash,
    output logic [`STL_SQ_LANES*`STL_SF_W-1:0]  exp_chg_state,
    output logic                                exp_sync_added,
    output logic                                exp_sync_removed,
    output logic                                exp_sync_inc,
    output logic [SLOT_W-1:0]                   exp_sync_inc_slot,
    output logic                                exp_sync_dec,
    output logic [SLOT_W-1:0]                   exp_sync_dec_slot,
    output logic                                exp_twice
);

    localparam BUCKETS = 1 << BKT_W;
    localparam WAYS    = `STL_LOC_WAYS;
    localparam STASH   = `STL_STASH;
    localparam LOCS    = `STL_LOC_N;
    localparam ENT_W   = `STL_ENT_W;
    localparam ROW_W   = 4 * ENT_W;
    localparam TICK_W  = `STL_TICK_W;
    localparam FTICK_W = `STL_FTICK_W;
    localparam GAP_W   = `STL_GAP_W;
    localparam SLOT_F  = `STL_SLOT_MAX_W;
    localparam FP_W    = `STL_FP_W;

    // ------------------------------------------------------------------------
    // Operation at L15
    // ------------------------------------------------------------------------
    logic                op_valid;
    logic [`STL_CTX_W-1:0] op_ctx;
    logic                op_need;
    logic [2:0]          op_status;
    logic [SLOT_W-1:0]   op_slot;

    always @(posedge clk) begin
        if (rst) begin
            op_valid <= 1'b0;
        end else begin
            op_valid <= in_valid;
        end
        if (in_valid) begin
            op_ctx    <= in_ctx;
            op_need   <= in_need_sel;
            op_status <= in_sel_status;
            op_slot   <= in_sel_slot;
        end
    end

    logic               scan;
    logic               fin;
    logic               reset_bit;
    logic               syn;
    logic               pvalid;
    logic               parity;
    logic [SLOT_F-1:0]  base;
    logic [3:0]         size_log;
    logic [12:0]        upcnt;
    logic [FP_W-1:0]    fp;
    logic [BKT_W-1:0]   bkt_a;
    logic [BKT_W-1:0]   bkt_b;
    logic [`STL_STASH_W-1:0] scan_stash;
    logic [TICK_W-1:0]  op_tick;
    logic [FTICK_W-1:0] op_ftick;
    logic [GAP_W-1:0]   gap;
    logic               sync;
    logic               walk;
    logic               no_age;
    logic               no_purge;
    logic               restamp;

    always @(*) begin
        scan       = op_ctx[`STL_CTX_SCAN];
        fin        = op_ctx[`STL_CTX_FIN];
        reset_bit  = op_ctx[`STL_CTX_RST];
        syn        = op_ctx[`STL_CTX_SYN];
        pvalid     = op_ctx[`STL_CTX_PVALID];
        parity     = (op_ctx[`STL_CTX_EPOCH] & 8'd1) != 8'd0;
        base       = op_ctx[`STL_CTX_BASE];
        size_log   = op_ctx[`STL_CTX_SIZE_LOG];
        upcnt      = op_ctx[`STL_CTX_UPCNT];
        fp         = op_ctx[`STL_CTX_FP];
        bkt_a      = op_ctx[`STL_CTX_BKT_A] & {BKT_W{1'b1}};
        bkt_b      = op_ctx[`STL_CTX_BKT_B] & {BKT_W{1'b1}};
        scan_stash = op_ctx[`STL_CTX_BKT_A] & {`STL_STASH_W{1'b1}};
        op_tick    = op_ctx[`STL_CTX_TICK];
        op_ftick   = op_ctx[`STL_CTX_FTICK];
        gap        = op_ctx[`STL_CTX_GAP];
        sync       = op_ctx[`STL_CTX_SYNC];
        walk       = op_ctx[`STL_CTX_WALK];
        no_age     = op_ctx[`STL_CTX_NO_AGE];
        no_purge   = op_ctx[`STL_CTX_NO_PURGE];
        restamp    = op_ctx[`STL_CTX_RESTAMP];
    end

    // ------------------------------------------------------------------------
    // Table state, as left by every operation already decided
    // ------------------------------------------------------------------------
    // lost marks a way stored with an uncorrectable injected error
    logic [ROW_W-1:0] table_a [0:BUCKETS-1];
    logic [ROW_W-1:0] table_b [0:BUCKETS-1];
    logic [3:0]       lost_a  [0:BUCKETS-1];
    logic [3:0]       lost_b  [0:BUCKETS-1];
    logic [ENT_W-1:0] stash   [0:STASH-1];

    // ------------------------------------------------------------------------
    // Locations seen by the operation
    // ------------------------------------------------------------------------
    // The injection flag of the operation one ahead arrives with its write,
    // so a way it has just written is marked lost here as well.
    logic [LOCS*ENT_W-1:0] entry;
    logic [LOCS-1:0]       lost;
    logic [LOCS-1:0]       usable;
    logic [LOCS-1:0]       match;
    logic [LOCS*TICK_W-1:0] age;
    logic [ENT_W-1:0]      one;
    logic                  same_row;
    integer                loc;

    always @(*) begin
        entry = {stash[7], stash[6], stash[5], stash[4], stash[3], stash[2], stash[1], stash[0],
                 table_b[bkt_b], table_a[bkt_a]};
        lost  = {{STASH{1'b0}}, lost_b[bkt_b], lost_a[bkt_a]};
        for (loc = 0; loc < WAYS; loc = loc + 1) begin
            same_row = (loc < 4) ? (exp_ctx[`STL_CTX_BKT_A] & {BKT_W{1'b1}}) == bkt_a :
                                   (exp_ctx[`STL_CTX_BKT_B] & {BKT_W{1'b1}}) == bkt_b;
            if (exp_valid && inject_lost && exp_new[loc] && same_row) begin
                lost[loc] = 1'b1;
            end
        end
        for (loc = 0; loc < LOCS; loc = loc + 1) begin
            one = entry[loc*ENT_W +: ENT_W];
            usable[loc] = one[`STL_ENT_VALID] && !lost[loc];
            match[loc]  = usable[loc] && (one[`STL_ENT_FP] == fp);
            age[loc*TICK_W +: TICK_W] = op_tick - one[`STL_ENT_TICK];
        end
    end

    // ------------------------------------------------------------------------
    // Hit and member check
    // ------------------------------------------------------------------------
    logic [LOCS-1:0]   hit_loc;
    logic [ENT_W-1:0]  hit_entry;
    logic [SLOT_F-1:0] hit_member;
    logic              hit;
    logic              member_ok;

    always @(*) begin
        hit_loc   = {LOCS{1'b0}};
        hit_entry = {ENT_W{1'b0}};
        for (loc = LOCS - 1; loc >= 0; loc = loc - 1) begin
            if (match[loc]) begin
                hit_loc   = {{(LOCS-1){1'b0}}, 1'b1} << loc;
                hit_entry = entry[loc*ENT_W +: ENT_W];
            end
        end
        hit        = |match;
    end

    // A standby promoted outside IN_SYNC can hold a key twice. The lookup
    // then decides on the first matching location alone.
    logic               twice;
    logic               hit_closing;
    logic               hit_mark;
    logic [TICK_W-1:0]  hit_age;
    logic [FTICK_W-1:0] hit_fage;

    always @(*) begin
        twice       = $countones(match) > 1;
        hit_member  = hit_entry[`STL_ENT_SLOT];
        hit_closing = hit_entry[`STL_ENT_CLOSING];
        hit_mark    = hit_entry[`STL_ENT_MARK];
        hit_age     = op_tick - hit_entry[`STL_ENT_TICK];
        hit_fage    = op_ftick - hit_entry[`STL_ENT_FSTAMP];

        member_ok = (((hit_member ^ base) >> size_log) == {SLOT_F{1'b0}}) &&
                    (parity ? keep_map1[hit_member[SLOT_W-1:0]] :
                              keep_map0[hit_member[SLOT_W-1:0]]);
    end

    // ------------------------------------------------------------------------
    // Insert placement
    // ------------------------------------------------------------------------
    logic [2:0]       count_a;
    logic [2:0]       count_b;
    logic [LOCS-1:0]  place;
    logic [2:0]       victim;
    logic             evict;
    integer           way;

    always @(*) begin
        count_a = 3'd0;
        count_b = 3'd0;
        for (way = 0; way < 4; way = way + 1) begin
            count_a = count_a + usable[way];
            count_b = count_b + usable[4+way];
        end

        victim = 3'd0;
        for (way = 1; way < WAYS; way = way + 1) begin
            if (age[way*TICK_W +: TICK_W] > age[victim*TICK_W +: TICK_W]) begin
                victim = way;
            end
        end

        place = {LOCS{1'b0}};
        evict = 1'b0;
        if (count_a != 3'd4 || count_b != 3'd4) begin
            for (way = 3; way >= 0; way = way - 1) begin
                if (count_b < count_a) begin
                    if (!usable[4+way]) place = {{(LOCS-1){1'b0}}, 1'b1} << (4 + way);
                end else begin
                    if (!usable[way]) place = {{(LOCS-1){1'b0}}, 1'b1} << way;
                end
            end
        end else begin
            for (loc = LOCS - 1; loc >= WAYS; loc = loc - 1) begin
                if (!usable[loc]) place = {{(LOCS-1){1'b0}}, 1'b1} << loc;
            end
            if (place == {LOCS{1'b0}}) begin
                place = {{(LOCS-1){1'b0}}, 1'b1} << victim;
                evict = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Scan op deletions
    // ------------------------------------------------------------------------
    logic [LOCS-1:0]   covered;
    logic [LOCS-1:0]   expire;
    logic [SLOT_F-1:0] member;
    logic [TICK_W-1:0] one_age;
    logic              retired;

    // A standby's scan op removes nothing, and a restamp or a walk op with
    // the scanner off neither ages nor closes
    always @(*) begin
        covered = {{STASH{1'b0}}, {WAYS{1'b1}}};
        covered[WAYS + scan_stash] = 1'b1;
        for (loc = 0; loc < LOCS; loc = loc + 1) begin
            one     = entry[loc*ENT_W +: ENT_W];
            member  = one[`STL_ENT_SLOT];
            one_age = age[loc*TICK_W +: TICK_W];
            retired = !keep_map0[member[SLOT_W-1:0]] && !keep_map1[member[SLOT_W-1:0]];
            expire[loc] = usable[loc] && covered[loc] &&
                          ((retired && !no_purge) ||
                           (!retired && !no_age &&
                            ((one[`STL_ENT_CLOSING] && one_age >= close_timeout) ||
                             (idle_timeout != {TICK_W{1'b0}} && one_age >= idle_timeout))));
        end
    end

    // ------------------------------------------------------------------------
    // Rules in order
    // ------------------------------------------------------------------------
    // Entries are built field by field, so that a swapped field in the
    // selector's packing shows up as a mismatch
    function automatic logic [ENT_W-1:0] written(input logic               mark,
                                                 input logic               closing,
                                                 input logic [FP_W-1:0]    key,
                                                 input logic [SLOT_F-1:0]  member,
                                                 input logic [TICK_W-1:0]  last_seen,
                                                 input logic [FTICK_W-1:0] stamp);
        written                   = '0;
        written[`STL_ENT_VALID]   = 1'b1;
        written[`STL_ENT_MARK]    = mark;
        written[`STL_ENT_CLOSING] = closing;
        written[`STL_ENT_FP]      = key;
        written[`STL_ENT_SLOT]    = member;
        written[`STL_ENT_TICK]    = last_seen;
        written[`STL_ENT_FSTAMP]  = stamp;
    endfunction

    logic              lookup;
    logic              resolved;
    logic              empty;
    logic              select;
    logic              rule_hit;
    logic              rehome;
    logic              insert;
    logic              delete;
    logic              closing_new;
    logic              flowlet_pool;
    logic              marked;
    logic              at_boundary;
    logic              new_flowlet;
    logic              keep_hit;
    logic              rewrite;
    logic [FTICK_W-1:0] flowlet_age;
    logic [TICK_W-1:0]  coarse_age;
    logic [LOCS-1:0]   new_loc;
    logic [LOCS-1:0]   inv_loc;
    logic [ENT_W-1:0]  new_entry;
    logic [SLOT_F-1:0] dec_member;
    logic [2:0]        dec_status;
    logic [SLOT_F-1:0] sel_member;
    logic [LOCS-1:0]   sync_loc;
    logic [LOCS-1:0]   stamp_loc;

    function automatic logic [ENT_W-1:0] stamped(input logic [ENT_W-1:0] one_entry);
        stamped                  = one_entry;
        stamped[`STL_ENT_TICK]   = op_tick;
        stamped[`STL_ENT_FSTAMP] = op_ftick;
    endfunction

    always @(*) begin
        sync_loc = {LOCS{1'b0}};
        if (op_ctx[`STL_CTX_SYNC_STASH]) begin
            sync_loc[WAYS + scan_stash] = 1'b1;
        end else begin
            sync_loc[{op_ctx[`STL_CTX_SYNC_SUB], op_ctx[`STL_CTX_SYNC_WAY]}] = 1'b1;
        end
    end

    always @(*) begin
        lookup      = op_valid && !scan;
        resolved    = lookup && pvalid;
        sel_member  = {{(SLOT_F-SLOT_W){1'b0}}, op_slot};
        // No member from the selection, EMPTY or LIMIT
        empty       = (upcnt == 13'd0) || (op_status == `STL_STS_EMPTY) ||
                      (op_status == `STL_STS_LIMIT);
        rule_hit    = resolved && hit && member_ok;
        closing_new = fin ? 1'b1 : (syn ? 1'b0 : hit_closing);

        // Flowlet rules of a kept member, in order: RST, no mark, boundary
        flowlet_pool = gap != '0;
        marked       = hit_mark;
        flowlet_age  = hit_fage;
        coarse_age   = hit_age;
        at_boundary  = rule_hit && flowlet_pool && !reset_bit && marked && !fin &&
                       (flowlet_age > FTICK_W'(gap) || coarse_age >= TICK_W'(2));
        new_flowlet  = at_boundary && !empty;
        keep_hit     = rule_hit && !new_flowlet;

        select      = resolved && (!rule_hit || at_boundary);
        rehome      = resolved && hit && !rule_hit && !empty && !reset_bit;
        insert      = resolved && !hit && !empty && !fin && !reset_bit;
        delete      = reset_bit && (rule_hit || (resolved && hit && !empty));

        if (flowlet_pool) begin
            rewrite = !marked || closing_new != hit_closing ||
                      hit_age != '0 || hit_fage != '0;
        end else begin
            rewrite = marked || closing_new != hit_closing || hit_age != '0;
        end

        new_loc   = {LOCS{1'b0}};
        inv_loc   = {LOCS{1'b0}};
        new_entry = {ENT_W{1'b0}};
        if (delete) begin
            inv_loc = hit_loc;
        end else if (new_flowlet) begin
            new_loc   = hit_loc;
            new_entry = written(1'b1, closing_new, fp, sel_member, op_tick, op_ftick);
        end else if (keep_hit) begin
            if (rewrite) begin
                new_loc   = hit_loc;
                new_entry = written(flowlet_pool, closing_new, fp, hit_member, op_tick, op_ftick);
            end
        end else if (rehome) begin
            new_loc   = hit_loc;
            new_entry = written(flowlet_pool, closing_new, fp, sel_member, op_tick, op_ftick);
        end else if (insert) begin
            new_loc   = place;
            new_entry = written(flowlet_pool, 1'b0, fp, sel_member, op_tick, op_ftick);
        end

        // A lost way is dropped by the lookup, scan op or sync op that reads it
        if (resolved || (op_valid && scan)) begin
            inv_loc = inv_loc | (lost & {{STASH{1'b0}}, {WAYS{1'b1}}});
        end
        if (op_valid && scan && !sync) begin
            inv_loc = inv_loc | expire;
        end

        // A sync op writes its record at its location exactly
        stamp_loc = {LOCS{1'b0}};
        if (op_valid && scan && sync) begin
            if (op_ctx[`STL_CTX_SYNC_VALID]) begin
                new_loc   = sync_loc;
                new_entry = written(1'b0, op_ctx[`STL_CTX_SYNC_CLOSING], fp,
                                    op_ctx[`STL_CTX_SYNC_MEMBER], op_tick, op_ftick);
            end else begin
                inv_loc = inv_loc | sync_loc;
            end
        end else if (op_valid && scan && restamp) begin
            stamp_loc = usable & covered & ~inv_loc;
            for (loc = WAYS; loc < LOCS; loc = loc + 1) begin
                if (stamp_loc[loc]) begin
                    new_loc   = {{(LOCS-1){1'b0}}, 1'b1} << loc;
                    new_entry = stamped(entry[loc*ENT_W +: ENT_W]);
                end
            end
        end
        inv_loc = inv_loc & ~new_loc;

        dec_member = keep_hit ? hit_member :
                     (select && !empty) ? sel_member : {SLOT_F{1'b0}};
        dec_status = !pvalid ? `STL_STS_NOPOOL :
                     keep_hit ? `STL_STS_HIT :
                     empty && upcnt == 13'd0 ? `STL_STS_EMPTY : op_status;
    end

    // ------------------------------------------------------------------------
    // Flow state changes and sync counts
    // ------------------------------------------------------------------------
    function automatic logic [`STL_SF_W-1:0] flow_state(input logic valid, input logic [ENT_W-1:0] one_entry);
        flow_state = '0;
        if (valid) begin
            flow_state[`STL_SF_VALID]   = 1'b1;
            flow_state[`STL_SF_CLOSING] = one_entry[`STL_ENT_CLOSING];
            flow_state[`STL_SF_FP]      = one_entry[`STL_ENT_FP];
            flow_state[`STL_SF_MEMBER]  = one_entry[`STL_ENT_SLOT];
        end
    endfunction

    logic [LOCS-1:0]        after_valid;
    logic [LOCS*ENT_W-1:0]  after_entry;
    logic [LOCS-1:0]        held;
    logic [LOCS-1:0]        changed;
    logic [`STL_SQ_LANES-1:0] chg_mask;
    logic [`STL_STASH_W-1:0] chg_stash;
    logic [`STL_SQ_LANES*`STL_SF_W-1:0] chg_state;
    logic [ENT_W-1:0]       old_one;
    logic [ENT_W-1:0]       new_one;
    logic [SLOT_F-1:0]      old_member;
    logic                   sync_held;

    always @(*) begin
        held = usable | ({{STASH{1'b0}}, lost_stored} & lost);
        for (loc = 0; loc < LOCS; loc = loc + 1) begin
            old_one = entry[loc*ENT_W +: ENT_W];
            new_one = new_loc[loc] ? new_entry : old_one;
            after_entry[loc*ENT_W +: ENT_W] = new_one;
            after_valid[loc] = new_loc[loc] || (usable[loc] && !inv_loc[loc]);
            changed[loc] = (held[loc] != after_valid[loc]) ||
                           (after_valid[loc] && (!usable[loc] ||
                                                 new_one[`STL_ENT_FP] != old_one[`STL_ENT_FP] ||
                                                 new_one[`STL_ENT_SLOT] != old_one[`STL_ENT_SLOT] ||
                                                 new_one[`STL_ENT_CLOSING] != old_one[`STL_ENT_CLOSING]));
        end

        chg_stash = scan_stash;
        if (!scan) begin
            for (loc = WAYS; loc < LOCS; loc = loc + 1) begin
                if (changed[loc]) begin
                    chg_stash = loc - WAYS;
                end
            end
        end
        chg_mask = {changed[WAYS + chg_stash], changed[WAYS-1:0]};
        if (!op_valid || (scan && sync)) begin
            chg_mask = '0;
        end else if (scan && walk) begin
            chg_mask = '1;
        end
        for (loc = 0; loc < WAYS; loc = loc + 1) begin
            chg_state[loc*`STL_SF_W +: `STL_SF_W] = flow_state(after_valid[loc], after_entry[loc*ENT_W +: ENT_W]);
        end
        chg_state[WAYS*`STL_SF_W +: `STL_SF_W] = flow_state(after_valid[WAYS + chg_stash],
                                                           after_entry[(WAYS + chg_stash)*ENT_W +: ENT_W]);

        old_member = '0;
        for (loc = 0; loc < LOCS; loc = loc + 1) begin
            if (sync_loc[loc]) begin
                old_member = entry[loc*ENT_W + `STL_ENT_SLOT_LSB +: SLOT_F];
            end
        end
        sync_held = |(usable & sync_loc);
    end

    // ------------------------------------------------------------------------
    // Expected outcome
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            exp_valid        <= 1'b0;
            exp_new          <= {LOCS{1'b0}};
            exp_inv          <= {LOCS{1'b0}};
            exp_chg_mask     <= '0;
            exp_sync_added   <= 1'b0;
            exp_sync_removed <= 1'b0;
            exp_twice        <= 1'b0;
        end else begin
            exp_valid        <= op_valid;
            exp_new          <= op_valid ? new_loc : {LOCS{1'b0}};
            exp_inv          <= op_valid ? inv_loc : {LOCS{1'b0}};
            exp_chg_mask     <= chg_mask;
            exp_sync_added   <= op_valid && scan && sync && op_ctx[`STL_CTX_SYNC_VALID] && !sync_held;
            exp_sync_removed <= op_valid && scan && sync && !op_ctx[`STL_CTX_SYNC_VALID] && sync_held;
            exp_twice        <= op_valid && hit && twice;
        end
        exp_ctx     <= op_ctx;
        exp_need    <= op_need;
        exp_select  <= select;
        exp_hit     <= keep_hit;
        exp_member  <= dec_member;
        exp_status  <= dec_status;
        exp_rehome  <= rehome;
        exp_insert  <= insert;
        exp_delete  <= delete;
        exp_closing <= (rule_hit || rehome) && fin && !reset_bit;
        exp_flowlet <= new_flowlet;
        exp_entry   <= new_entry;
        for (int way_index = 0; way_index < WAYS; way_index++) begin
            exp_ways[way_index*ENT_W +: ENT_W] <= stamp_loc[way_index] ?
                stamped(entry[way_index*ENT_W +: ENT_W]) : entry[way_index*ENT_W +: ENT_W];
        end
        exp_chg_stash <= chg_stash;
        exp_chg_state <= chg_state;

        // A sync op moves the live counts as a rehome does, a pair of one
        // slot cancelling
        exp_sync_inc      <= op_valid && scan && sync && op_ctx[`STL_CTX_SYNC_VALID] &&
                             !(sync_held && old_member == op_ctx[`STL_CTX_SYNC_MEMBER]);
        exp_sync_dec      <= op_valid && scan && sync && sync_held &&
                             !(op_ctx[`STL_CTX_SYNC_VALID] && old_member == op_ctx[`STL_CTX_SYNC_MEMBER]);
        exp_sync_inc_slot <= SLOT_W'(op_ctx[`STL_CTX_SYNC_MEMBER]);
        exp_sync_dec_slot <= old_member[SLOT_W-1:0];
    end

    // ------------------------------------------------------------------------
    // Table update
    // ------------------------------------------------------------------------
    logic [ROW_W-1:0] row_a;
    logic [ROW_W-1:0] row_b;
    logic [3:0]       row_lost_a;
    logic [3:0]       row_lost_b;
    integer           bucket;

    always @(*) begin
        row_a      = table_a[bkt_a];
        row_b      = table_b[bkt_b];
        row_lost_a = lost[3:0];
        row_lost_b = lost[7:4];
        for (way = 0; way < 4; way = way + 1) begin
            if (stamp_loc[way]) begin
                row_a[way*ENT_W +: ENT_W] = stamped(row_a[way*ENT_W +: ENT_W]);
            end
            if (stamp_loc[4+way]) begin
                row_b[way*ENT_W +: ENT_W] = stamped(row_b[way*ENT_W +: ENT_W]);
            end
            if (new_loc[way]) begin
                row_a[way*ENT_W +: ENT_W] = new_entry;
                row_lost_a[way]           = 1'b0;
            end else if (inv_loc[way]) begin
                row_a[way*ENT_W +: ENT_W] = {ENT_W{1'b0}};
                row_lost_a[way]           = 1'b0;
            end
            if (new_loc[4+way]) begin
                row_b[way*ENT_W +: ENT_W] = new_entry;
                row_lost_b[way]           = 1'b0;
            end else if (inv_loc[4+way]) begin
                row_b[way*ENT_W +: ENT_W] = {ENT_W{1'b0}};
                row_lost_b[way]           = 1'b0;
            end
        end
    end

    // The injected way of the operation one ahead is marked first, so a write
    // of the same way by this operation clears the mark again.
    logic [BKT_W-1:0] ahead_bkt_a;
    logic [BKT_W-1:0] ahead_bkt_b;

    always @(*) begin
        ahead_bkt_a = exp_ctx[`STL_CTX_BKT_A] & {BKT_W{1'b1}};
        ahead_bkt_b = exp_ctx[`STL_CTX_BKT_B] & {BKT_W{1'b1}};
    end

    always @(posedge clk) begin
        if (rst) begin
            for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin
                table_a[bucket] <= {ROW_W{1'b0}};
                table_b[bucket] <= {ROW_W{1'b0}};
                lost_a[bucket]  <= 4'd0;
                lost_b[bucket]  <= 4'd0;
            end
        end else begin
            if (exp_valid && inject_lost) begin
                if (|exp_new[3:0]) begin
                    lost_a[ahead_bkt_a] <= lost_a[ahead_bkt_a] | exp_new[3:0];
                end
                if (|exp_new[7:4]) begin
                    lost_b[ahead_bkt_b] <= lost_b[ahead_bkt_b] | exp_new[7:4];
                end
            end
            if (op_valid) begin
                table_a[bkt_a] <= row_a;
                table_b[bkt_b] <= row_b;
                lost_a[bkt_a]  <= row_lost_a;
                lost_b[bkt_b]  <= row_lost_b;
            end
        end
    end

    always @(posedge clk) begin
        for (loc = 0; loc < STASH; loc = loc + 1) begin
            if (rst) begin
                stash[loc] <= {ENT_W{1'b0}};
            end else if (op_valid && new_loc[WAYS+loc]) begin
                stash[loc] <= new_entry;
            end else if (op_valid && inv_loc[WAYS+loc]) begin
                stash[loc] <= {ENT_W{1'b0}};
            end
        end
    end

endmodule
