// ============================================================================
// stl_sel_conn.v : live count requests and scan op removals
// ============================================================================
`include "stl_defs.vh"

module stl_sel_conn #(
    parameter SLOT_W = `STL_DEF_SLOT_W
) (
    input  wire                                 clk,
    input  wire                                 rst,

    // Lookup being decided
    input  wire                                 lookup,
    input  wire                                 count_inc,
    input  wire                                 count_dec,
    input  wire                                 evicted,
    input  wire [2:0]                           victim,
    input  wire [SLOT_W-1:0]                    hit_member,
    input  wire [SLOT_W-1:0]                    sel_slot,

    // Sync op being decided, counted as a rehome is
    input  wire                                 sync_op,
    input  wire [SLOT_W-1:0]                    sync_member,
    input  wire [SLOT_W-1:0]                    sync_old_member,

    // Keep bits of the op's epoch
    input  wire                                 parity,
    input  wire [`STL_LOC_N-1:0]                near_new,
    input  wire [1:0]                           near_keep,
    input  wire                                 near_live,
    input  wire [(1<<SLOT_W)-1:0]               keep_map0,
    input  wire [(1<<SLOT_W)-1:0]               keep_map1,
    output reg  [`STL_LOC_N-1:0]                loc_keep,

    // Scan op being decided
    input  wire                                 scan_op,
    input  wire                                 no_age,
    input  wire                                 no_purge,
    input  wire [`STL_STASH_W-1:0]              stash_index,
    input  wire [`STL_LOC_N-1:0]                loc_valid,
    input  wire [`STL_LOC_N*SLOT_W-1:0]         loc_member,
    input  wire [`STL_LOC_N-1:0]                loc_closing,
    input  wire [`STL_LOC_N*`STL_TICK_W-1:0]    loc_age,
    input  wire [`STL_TICK_W-1:0]               idle_timeout,
    input  wire [`STL_TICK_W-1:0]               close_timeout,

    output reg  [`STL_LOC_N-1:0]                purge,
    output reg  [`STL_LOC_N-1:0]                closed,
    output reg  [`STL_LOC_N-1:0]                aged,

    output reg                                  conn_inc_valid,
    output reg  [SLOT_W-1:0]                    conn_inc_slot,
    output reg                                  conn_dec_valid,
    output reg  [SLOT_W-1:0]                    conn_dec_slot,
    output reg                                  conn_scan_valid,
    output reg  [SLOT_W-1:0]                    conn_scan_slot
);

    localparam N_SLOTS = (1 << SLOT_W);
    localparam WAYS    = `STL_LOC_WAYS;
    localparam STASH   = `STL_STASH;
    localparam LOCS    = `STL_LOC_N;
    localparam TICK_W  = `STL_TICK_W;
    localparam SPOTS   = WAYS + 1;

    integer location;

    // ------------------------------------------------------------------------
    // Lookup increment and decrement
    // ------------------------------------------------------------------------
    // An increment and a decrement of one slot cancel. The victim's match is
    // taken per way beside the age compares and picked by the victim index,
    // which keeps the slot compare off the end of the victim search.
    reg [WAYS-1:0] way_same;

    always @(*) begin
        for (location = 0; location < WAYS; location = location + 1) begin
            way_same[location] = loc_member[location*SLOT_W +: SLOT_W] == sel_slot;
        end
    end

    wire [SLOT_W-1:0] victim_member = loc_member[victim*SLOT_W +: SLOT_W];
    wire              same_slot     = sync_op ? (sync_old_member == sync_member) :
                                      evicted ? way_same[victim] : (hit_member == sel_slot);
    wire              cancel        = count_inc && count_dec && same_slot;

    always @(posedge clk) begin
        if (rst) begin
            conn_inc_valid <= 1'b0;
            conn_dec_valid <= 1'b0;
        end else begin
            conn_inc_valid <= count_inc && !cancel;
            conn_dec_valid <= count_dec && !cancel;
        end
    end

    always @(posedge clk) begin
        if (lookup || sync_op) begin
            conn_inc_slot <= sync_op ? sync_member : sel_slot;
            conn_dec_slot <= sync_op ? sync_old_member : (evicted ? victim_member : hit_member);
        end
    end

    // ------------------------------------------------------------------------
    // Keep bits of each location
    // ------------------------------------------------------------------------
    // A lookup reads the copy of its epoch and a scan op either copy. The
    // write of one ahead carries the keep bits of the member it stores. A
    // kept rewrite carries none, so its member is read from the map, which
    // does not move for an epoch while a lookup of that epoch is in flight.
    wire [N_SLOTS-1:0] keep_op   = scan_op ? (keep_map0 | keep_map1) :
                                             (parity ? keep_map1 : keep_map0);
    wire               keep_near = scan_op ? (|near_keep) : (parity ? near_keep[1] : near_keep[0]);
    reg  [SLOT_W-1:0]  one_member;

    always @(*) begin
        for (location = 0; location < LOCS; location = location + 1) begin
            one_member = loc_member[location*SLOT_W +: SLOT_W];
            loc_keep[location] = (near_new[location] && !near_live) ? keep_near : keep_op[one_member];
        end
    end

    // ------------------------------------------------------------------------
    // Scan op removals
    // ------------------------------------------------------------------------
    wire [LOCS-1:0]    scan_loc = {({{(STASH-1){1'b0}}, 1'b1} << stash_index), {WAYS{1'b1}}};

    reg                retired;
    reg  [TICK_W-1:0]  one_age;

    always @(*) begin
        for (location = 0; location < LOCS; location = location + 1) begin
            one_age    = loc_age[location*TICK_W +: TICK_W];
            retired    = !loc_keep[location];

            purge[location]  = retired;
            closed[location] = !retired && loc_closing[location] && (one_age >= close_timeout);
            aged[location]   = !retired && !closed[location] && (idle_timeout != {TICK_W{1'b0}}) &&
                               (one_age >= idle_timeout);
        end
        purge  = purge  & loc_valid & scan_loc & {LOCS{scan_op && !no_purge}};
        closed = closed & loc_valid & scan_loc & {LOCS{scan_op && !no_age}};
        aged   = aged   & loc_valid & scan_loc & {LOCS{scan_op && !no_age}};
    end

    // ------------------------------------------------------------------------
    // Members of the removed entries, ways then the op's stash entry
    // ------------------------------------------------------------------------
    wire [LOCS-1:0]         removed = purge | closed | aged;
    wire [SPOTS-1:0]        spot_removed = {|removed[LOCS-1:WAYS], removed[WAYS-1:0]};
    reg  [SPOTS*SLOT_W-1:0] spot_member;

    always @(*) begin
        spot_member = {{SLOT_W{1'b0}}, loc_member[WAYS*SLOT_W-1:0]};
        for (location = WAYS; location < LOCS; location = location + 1) begin
            if (removed[location]) begin
                spot_member[WAYS*SLOT_W +: SLOT_W] = spot_member[WAYS*SLOT_W +: SLOT_W] |
                                                     loc_member[location*SLOT_W +: SLOT_W];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Scan decrements, one a clock
    // ------------------------------------------------------------------------
    // The first leaves at the op's decision edge and the rest follow in
    // location order. Scan ops come at least SPOTS clocks apart, so the
    // list is empty when the next op arrives.
    reg  [SPOTS-1:0]        left_reg;
    reg  [SPOTS*SLOT_W-1:0] member_reg;

    wire [SPOTS-1:0]        pending = scan_op ? spot_removed : left_reg;
    wire [SPOTS*SLOT_W-1:0] source  = scan_op ? spot_member : member_reg;
    wire [SPOTS-1:0]        first   = pending & (~pending + {{(SPOTS-1){1'b0}}, 1'b1});
    reg  [SLOT_W-1:0]       first_member;

    always @(*) begin
        first_member = {SLOT_W{1'b0}};
        for (location = 0; location < SPOTS; location = location + 1) begin
            if (first[location]) begin
                first_member = first_member | source[location*SLOT_W +: SLOT_W];
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            left_reg        <= {SPOTS{1'b0}};
            conn_scan_valid <= 1'b0;
        end else begin
            left_reg        <= pending & ~first;
            conn_scan_valid <= |pending;
        end
    end

    always @(posedge clk) begin
        if (scan_op) begin
            member_reg <= spot_member;
        end
        if (|pending) begin
            conn_scan_slot <= first_member;
        end
    end

endmodule
