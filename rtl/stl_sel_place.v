// ============================================================================
// stl_sel_place.v : insert location and eviction victim of a new flow
// ============================================================================
`include "stl_defs.vh"

module stl_sel_place (
    input  wire [`STL_LOC_N-1:0]             loc_valid,
    input  wire [`STL_LOC_N*`STL_TICK_W-1:0] loc_age,

    output wire [`STL_LOC_N-1:0]             place_loc,
    output wire                              evict,
    output reg  [2:0]                        victim
);

    localparam LOCS   = `STL_LOC_N;
    localparam TICK_W = `STL_TICK_W;

    function [2:0] count4;
        input [3:0] bits;
        begin
            count4 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
        end
    endfunction

    function [LOCS-1:0] lowest;
        input [LOCS-1:0] bits;
        begin
            lowest = bits & (~bits + {{(LOCS-1){1'b0}}, 1'b1});
        end
    endfunction

    // ------------------------------------------------------------------------
    // Free ways and stash entries
    // ------------------------------------------------------------------------
    wire [2:0]      count_a = count4(loc_valid[3:0]);
    wire [2:0]      count_b = count4(loc_valid[7:4]);
    wire            room    = (count_a != 3'd4) || (count_b != 3'd4);
    wire            take_b  = count_b < count_a;
    wire [LOCS-1:0] free    = ~loc_valid;
    wire [LOCS-1:0] free_a  = {12'd0, free[3:0]};
    wire [LOCS-1:0] free_b  = {8'd0, free[7:4], 4'd0};
    wire [LOCS-1:0] free_s  = {free[15:8], 8'd0};

    // ------------------------------------------------------------------------
    // Oldest way, the lower location winning ties
    // ------------------------------------------------------------------------
    reg [TICK_W-1:0] pair_age [0:5];
    reg [2:0]        pair_way [0:5];

    integer location;
    always @(*) begin
        for (location = 0; location < 4; location = location + 1) begin
            if (loc_age[(2*location+1)*TICK_W +: TICK_W] > loc_age[2*location*TICK_W +: TICK_W]) begin
                pair_way[location] = {location[1:0], 1'b1};
            end else begin
                pair_way[location] = {location[1:0], 1'b0};
            end
            pair_age[location] = loc_age[pair_way[location]*TICK_W +: TICK_W];
        end
        pair_way[4] = (pair_age[1] > pair_age[0]) ? pair_way[1] : pair_way[0];
        pair_age[4] = (pair_age[1] > pair_age[0]) ? pair_age[1] : pair_age[0];
        pair_way[5] = (pair_age[3] > pair_age[2]) ? pair_way[3] : pair_way[2];
        pair_age[5] = (pair_age[3] > pair_age[2]) ? pair_age[3] : pair_age[2];
        victim      = (pair_age[5] > pair_age[4]) ? pair_way[5] : pair_way[4];
    end

    assign place_loc = room ? lowest(take_b ? free_b : free_a) :
                       (|free_s) ? lowest(free_s) :
                       ({{(LOCS-1){1'b0}}, 1'b1} << victim);
    assign evict     = !room && !(|free_s);

endmodule
