// ============================================================================
// stl_conn_walk.v : ramp walker of the connection unit
// ============================================================================
`include "stl_defs.vh"

// The index is zero after reset and advances every clock. Slot 2k is visited
// in the even clock with index 2k and slot 2k + 1 in the odd clock after it;
// each visit computes the stage due from the ramp time of its own clock. The
// ramp rows of a pair are read two clocks before its even visit.
module stl_conn_walk #(
    parameter SLOT_W = 12
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   init_done,
    input  wire [31:0]                            ramp_period,
    input  wire [15:0]                            ramp_time,

    // Index and reads
    output wire                                   walk_even,
    output wire [SLOT_W-2:0]                      walk_row,
    output wire [SLOT_W-2:0]                      walk_next_row,
    input  wire [1:0]                             next_ramping,
    output wire                                   pre_read,
    input  wire [2*`STL_CONN_RR_W-1:0]            ramp_row,
    output wire                                   walk_read,

    // Configuration events
    input  wire [`STL_CONN_EVENTS-1:0]            ev_add,
    input  wire [`STL_CONN_EVENTS-1:0]            ev_start,
    input  wire [`STL_CONN_EVENTS*SLOT_W-1:0]     ev_slot,
    input  wire [3*16-1:0]                        ev_stamp,

    // Visits for the lanes and their stages, two clocks after the visit
    output wire                                   act_e,
    output wire [SLOT_W-1:0]                      visit_e_slot,
    output wire [`STL_CONN_STAGE_W-1:0]           even_stage,
    output wire                                   act_o,
    output wire [SLOT_W-1:0]                      odd_slot,
    output wire [`STL_CONN_STAGE_W-1:0]           odd_stage,

    // Stage writes, entry 2 of time X - 2 and entry 3 of time X - 3
    output wire                                   wv2_valid,
    output wire [SLOT_W-1:0]                      wv2_slot,
    output wire [`STL_CONN_STAGE_W-1:0]           wv2_stage,
    output reg                                    wv3_valid_reg,
    output reg  [SLOT_W-1:0]                      wv3_slot_reg,
    output reg  [`STL_CONN_STAGE_W-1:0]           wv3_stage_reg
);

    localparam ROW_W  = SLOT_W - 1;
    localparam ST_W   = `STL_CONN_STAGE_W;
    localparam RR_W   = `STL_CONN_RR_W;
    localparam EVENTS = `STL_CONN_EVENTS;

    localparam [ST_W-1:0] STAGE_TOP = `STL_CONN_STAGE_TOP;

    wire unused_flags = &{1'b0, ramp_row[`STL_CONN_RR_HOLD], ramp_row[`STL_CONN_RR_ARMED],
                          ramp_row[RR_W + `STL_CONN_RR_HOLD], ramp_row[RR_W + `STL_CONN_RR_ARMED]};

    // Even clock (index 2k): pair k is visited and read, and the ramp rows of
    // pair k + 1 are read. Odd clock (index 2k + 1): the shared lane serves
    // the configuration stage or the window.
    reg  [SLOT_W-1:0] walk_index_reg;

    always @(posedge clk) begin
        if (rst) begin
            walk_index_reg <= {SLOT_W{1'b0}};
        end else begin
            walk_index_reg <= walk_index_reg + 1'b1;
        end
    end

    assign walk_even     = !walk_index_reg[0];
    assign walk_row      = walk_index_reg[SLOT_W-1:1];
    assign walk_next_row = walk_row + 1'b1;

    // Ramp rows of the next pair, read when either slot ramps or has just
    // started
    wire pre_ramping_e = next_ramping[0];
    wire pre_ramping_o = next_ramping[1];
    reg  pre_started;
    integer e;

    always @(*) begin
        pre_started   = 1'b0;
        for (e = 0; e <= 3; e = e + 1) begin
            if (ev_start[e] && (ev_slot[e*SLOT_W+1 +: ROW_W] == walk_next_row)) begin
                pre_started = 1'b1;
            end
        end
    end

    assign pre_read = walk_even && init_done && (pre_ramping_e || pre_ramping_o || pre_started);

    reg              pv1_valid_reg;
    reg              pv1_ramping_e_reg;
    reg              pv1_ramping_o_reg;
    reg              pv2_valid_reg;
    reg              pv2_ramping_e_reg;
    reg              pv2_ramping_o_reg;
    reg [15:0]       pv2_stamp_e_reg;
    reg [15:0]       pv2_stamp_o_reg;
    reg [2:0]        pv2_ramp_e_reg;
    reg [2:0]        pv2_ramp_o_reg;

    always @(posedge clk) begin
        if (rst) begin
            pv1_valid_reg <= 1'b0;
            pv2_valid_reg <= 1'b0;
        end else begin
            pv1_valid_reg <= pre_read;
            pv2_valid_reg <= pv1_valid_reg;
        end
    end

    always @(posedge clk) begin
        pv1_ramping_e_reg <= pre_ramping_e;
        pv1_ramping_o_reg <= pre_ramping_o;
        pv2_ramping_e_reg <= pv1_ramping_e_reg;
        pv2_ramping_o_reg <= pv1_ramping_o_reg;
        pv2_stamp_e_reg   <= ramp_row[0 +: 16];
        pv2_stamp_o_reg   <= ramp_row[RR_W +: 16];
        pv2_ramp_e_reg    <= ramp_row[16 +: 3];
        pv2_ramp_o_reg    <= ramp_row[RR_W+16 +: 3];
    end

    // Ramp state at the visit time: the map bit read two clocks before,
    // followed by the events since (entries 5 to 1, or 6 to 1 for the odd
    // visit). A start of the visit's own time waits for the next visit, and
    // an add of that time ends the visit.
    function [16:0] visit_state;
        input                     ramping;
        input [15:0]              stamp;
        input [SLOT_W-1:0]        slot;
        input                     odd;
        input [EVENTS-1:0]        adds;
        input [EVENTS-1:0]        starts;
        input [EVENTS*SLOT_W-1:0] slots;
        input [3*16-1:0]          stamps;
        integer                   j;
        begin
            visit_state = {ramping, stamp};
            for (j = EVENTS - 1; j >= 1; j = j - 1) begin
                if ((j <= 5) || odd) begin
                    if (adds[j] && (slots[j*SLOT_W +: SLOT_W] == slot)) begin
                        visit_state[16] = 1'b0;
                    end
                    if (starts[j] && (slots[j*SLOT_W +: SLOT_W] == slot)) begin
                        visit_state[16] = 1'b1;
                        if (j <= 2) begin
                            visit_state[15:0] = stamps[j*16 +: 16];
                        end
                    end
                end
            end
            if (adds[0] && (slots[0 +: SLOT_W] == slot)) begin
                visit_state[16] = 1'b0;
            end
        end
    endfunction

    // Even visit, time V: events of times V - 5 to V
    assign visit_e_slot = {walk_row, 1'b0};
    wire [SLOT_W-1:0] visit_o_slot = {walk_row, 1'b1};
    wire [16:0]       visit_e      = visit_state(pv2_ramping_e_reg,
                                                 pv2_stamp_e_reg,
                                                 visit_e_slot, 1'b0, ev_add, ev_start,
                                                 ev_slot, ev_stamp);
    wire [16:0]       maybe_o      = visit_state(pv2_ramping_o_reg,
                                                 pv2_stamp_o_reg,
                                                 visit_o_slot, 1'b0, ev_add, ev_start,
                                                 ev_slot, ev_stamp);
    assign act_e        = walk_even && pv2_valid_reg && visit_e[16];
    wire              unused_maybe = &{1'b0, maybe_o[15:0]};
    assign walk_read    = walk_even && pv2_valid_reg && (visit_e[16] || maybe_o[16]);

    reg               wk1_read_reg;
    reg               wk1_act_e_reg;
    reg [15:0]        wk1_diff_e_reg;
    reg [2:0]         wk1_ramp_e_reg;
    reg               wk1_ramping_o_reg;
    reg [15:0]        wk1_stamp_o_reg;
    reg [2:0]         wk1_ramp_o_reg;
    reg [SLOT_W-1:0]  wk1_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            wk1_read_reg  <= 1'b0;
            wk1_act_e_reg <= 1'b0;
        end else begin
            wk1_read_reg  <= walk_read;
            wk1_act_e_reg <= act_e;
        end
    end

    always @(posedge clk) begin
        wk1_diff_e_reg    <= ramp_time - visit_e[15:0];
        wk1_ramp_e_reg    <= pv2_ramp_e_reg;
        wk1_ramping_o_reg <= pv2_ramping_o_reg;
        wk1_stamp_o_reg   <= pv2_stamp_o_reg;
        wk1_ramp_o_reg    <= pv2_ramp_o_reg;
        wk1_slot_reg      <= visit_e_slot;
    end

    // Odd visit, time V + 1: events of times V - 5 to V + 1
    assign odd_slot = {wk1_slot_reg[SLOT_W-1:1], 1'b1};
    wire [16:0]       visit_o      = visit_state(wk1_ramping_o_reg, wk1_stamp_o_reg, odd_slot,
                                                 1'b1, ev_add, ev_start, ev_slot, ev_stamp);
    assign act_o        = wk1_read_reg && visit_o[16];

    function [ST_W-1:0] due_stage;
        input [15:0] diff;
        input [2:0]  ramp;
        input        stopped;
        reg   [15:0] steps;
        begin
            steps = diff >> (ramp - 3'd1);
            if (stopped || (ramp == 3'd0) || (steps >= 16'd4)) begin
                due_stage = STAGE_TOP;
            end else begin
                due_stage = steps[ST_W-1:0];
            end
        end
    endfunction

    wire ramp_stopped = (ramp_period == 32'd0);

    reg               wk_e2_valid_reg;
    reg  [SLOT_W-1:0] wk_e2_slot_reg;
    reg  [ST_W-1:0]   wk_e2_stage_reg;
    reg               wk_o3_valid_reg;
    reg  [ST_W-1:0]   wk_o3_stage_reg;
    reg  [SLOT_W-1:0] wk_o3_slot_reg;
    reg               wk2_act_o_reg;
    reg  [15:0]       wk2_diff_o_reg;
    reg  [2:0]        wk2_ramp_o_reg;
    reg  [SLOT_W-1:0] wk2_odd_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            wk_e2_valid_reg <= 1'b0;
            wk2_act_o_reg   <= 1'b0;
            wk_o3_valid_reg <= 1'b0;
        end else begin
            wk_e2_valid_reg <= wk1_act_e_reg;
            wk2_act_o_reg   <= act_o;
            wk_o3_valid_reg <= wk2_act_o_reg;
        end
    end

    always @(posedge clk) begin
        wk_e2_slot_reg   <= wk1_slot_reg;
        wk_e2_stage_reg  <= due_stage(wk1_diff_e_reg, wk1_ramp_e_reg, ramp_stopped);
        wk2_diff_o_reg   <= ramp_time - visit_o[15:0];
        wk2_ramp_o_reg   <= wk1_ramp_o_reg;
        wk2_odd_slot_reg <= odd_slot;
        wk_o3_slot_reg   <= wk2_odd_slot_reg;
        wk_o3_stage_reg  <= due_stage(wk2_diff_o_reg, wk2_ramp_o_reg, ramp_stopped);
    end

    // ------------------------------------------------------------------------
    // Stage writes
    // ------------------------------------------------------------------------
    assign even_stage = wk_e2_stage_reg;
    assign odd_stage  = wk_o3_stage_reg;
    assign wv2_valid  = wk_e2_valid_reg || wk_o3_valid_reg;
    assign wv2_slot   = wk_e2_valid_reg ? wk_e2_slot_reg : wk_o3_slot_reg;
    assign wv2_stage  = wk_e2_valid_reg ? wk_e2_stage_reg : wk_o3_stage_reg;

    always @(posedge clk) begin
        if (rst) begin
            wv3_valid_reg <= 1'b0;
        end else begin
            wv3_valid_reg <= wv2_valid;
        end
    end

    always @(posedge clk) begin
        wv3_slot_reg  <= wv2_slot;
        wv3_stage_reg <= wv2_stage;
    end

endmodule
