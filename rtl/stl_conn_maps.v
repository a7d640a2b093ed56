// ============================================================================
// stl_conn_maps.v : full, stage, ramp and source maps of the connection unit
// ============================================================================
`include "stl_defs.vh"

// Writes of a change of time t land at edge t + 4. Lookups of a lane in its
// third clock give the stage of its own time, and lookups of the shared and
// port lanes in their first clock give the count source that their rows hold.
module stl_conn_maps #(
    parameter SLOT_W = 12
) (
    input  wire                                   clk,
    input  wire                                   rst,

    // Full-bit writes that land at the next edge: the three port lanes, the
    // walker and the shared lane
    input  wire [4:0]                             full_wr_valid,
    input  wire [5*SLOT_W-1:0]                    full_wr_slot,
    input  wire [4:0]                             full_wr_val0,
    input  wire [4:0]                             full_wr_val1,
    input  wire [2:0]                             source_wr_en,
    input  wire [3*SLOT_W-1:0]                    source_wr_slot,

    // Configuration events: entry 3 lands at the next edge, entry 2 after it
    input  wire [SLOT_W-1:0]                      land_slot,
    input  wire                                   land_add,
    input  wire                                   land_start,
    input  wire                                   land_clear,
    input  wire                                   land_armed,
    input  wire                                   land_copy_full,
    input  wire                                   land_copy,
    input  wire [SLOT_W-1:0]                      next_slot,
    input  wire                                   next_add,
    input  wire                                   next_start,
    input  wire                                   next_armed,

    // Walker stage writes, entries 2 and 3
    input  wire                                   wv2_valid,
    input  wire [SLOT_W-1:0]                      wv2_slot,
    input  wire [`STL_CONN_STAGE_W-1:0]           wv2_stage,
    input  wire                                   wv3_valid_reg,
    input  wire [SLOT_W-1:0]                      wv3_slot_reg,
    input  wire [`STL_CONN_STAGE_W-1:0]           wv3_stage_reg,

    // Lookups
    input  wire [4*SLOT_W-1:0]                    stage_slot,
    output reg  [4*`STL_CONN_STAGE_W-1:0]         stage,
    input  wire [5*SLOT_W-1:0]                    source_slot,
    output reg  [5*2-1:0]                         source,
    input  wire [SLOT_W-2:0]                      pair_row,
    output wire [1:0]                             pair_ramping,
    input  wire [SLOT_W-1:0]                      window_slot,
    output wire                                   window_ramping,

    // Maps and their changes of the last edge
    output reg  [(1<<SLOT_W)-1:0]                 full_map0,
    output reg  [(1<<SLOT_W)-1:0]                 full_map1,
    output reg  [3:0]                             full_chg_valid,
    output reg  [4*SLOT_W-1:0]                    full_chg_slot,
    output reg  [3:0]                             full_chg_old0,
    output reg  [3:0]                             full_chg_old1
);

    localparam N_SLOTS = 1 << SLOT_W;
    localparam ST_W    = `STL_CONN_STAGE_W;

    localparam [ST_W-1:0] STAGE_TOP = `STL_CONN_STAGE_TOP;

    wire [N_SLOTS-1:0] slot_one = {{(N_SLOTS-1){1'b0}}, 1'b1};

    reg [ST_W-1:0]    stage_map  [0:N_SLOTS-1];
    reg [1:0]         source_map [0:N_SLOTS-1];
    reg [N_SLOTS-1:0] ramping_map;

    // ========================================================================
    // Lookups
    // ========================================================================
    // Stage and ramp flag of time X - 2 in the clock after edge X: the map
    // holds times up to X - 4, the event entries 3 and 2 the rest
    function [ST_W-1:0] stage_fwd;
        input [ST_W-1:0]   raw;
        input [SLOT_W-1:0] slot;
        input              walk3_valid;
        input [SLOT_W-1:0] walk3_slot;
        input [ST_W-1:0]   walk3_stage;
        input              add3;
        input              armed3;
        input [SLOT_W-1:0] slot3;
        input              walk2_valid;
        input [SLOT_W-1:0] walk2_slot;
        input [ST_W-1:0]   walk2_stage;
        input              add2;
        input              armed2;
        input [SLOT_W-1:0] slot2;
        begin
            stage_fwd = raw;
            if (walk3_valid && (walk3_slot == slot)) begin
                stage_fwd = walk3_stage;
            end
            if (add3 && (slot3 == slot)) begin
                stage_fwd = armed3 ? {ST_W{1'b0}} : STAGE_TOP;
            end
            if (walk2_valid && (walk2_slot == slot)) begin
                stage_fwd = walk2_stage;
            end
            if (add2 && (slot2 == slot)) begin
                stage_fwd = armed2 ? {ST_W{1'b0}} : STAGE_TOP;
            end
        end
    endfunction

    function ramping_fwd;
        input              raw;
        input [SLOT_W-1:0] slot;
        input              walk3_valid;
        input [SLOT_W-1:0] walk3_slot;
        input [ST_W-1:0]   walk3_stage;
        input              add3;
        input              start3;
        input [SLOT_W-1:0] slot3;
        input              walk2_valid;
        input [SLOT_W-1:0] walk2_slot;
        input [ST_W-1:0]   walk2_stage;
        input              add2;
        input              start2;
        input [SLOT_W-1:0] slot2;
        begin
            ramping_fwd = raw;
            if (walk3_valid && (walk3_slot == slot)) begin
                ramping_fwd = (walk3_stage != STAGE_TOP);
            end
            if ((add3 || start3) && (slot3 == slot)) begin
                ramping_fwd = start3;
            end
            if (walk2_valid && (walk2_slot == slot)) begin
                ramping_fwd = (walk2_stage != STAGE_TOP);
            end
            if ((add2 || start2) && (slot2 == slot)) begin
                ramping_fwd = start2;
            end
        end
    endfunction

    // Source of a slot as the rows read at the next edge hold it
    function [1:0] source_fwd;
        input [1:0]          raw;
        input [SLOT_W-1:0]   slot;
        input [2:0]          lane_wr;
        input [3*SLOT_W-1:0] lane_slot;
        input                clear;
        input [SLOT_W-1:0]   clear_slot;
        begin
            source_fwd = raw;
            if (lane_wr[2] && (lane_slot[2*SLOT_W +: SLOT_W] == slot)) begin
                source_fwd = `STL_CONN_SRC_SCAN;
            end
            if (lane_wr[1] && (lane_slot[1*SLOT_W +: SLOT_W] == slot)) begin
                source_fwd = `STL_CONN_SRC_DEC;
            end
            if (lane_wr[0] && (lane_slot[0*SLOT_W +: SLOT_W] == slot)) begin
                source_fwd = `STL_CONN_SRC_INC;
            end
            if (clear && (clear_slot == slot)) begin
                source_fwd = `STL_CONN_SRC_ZERO;
            end
        end
    endfunction

    integer l;

    always @(*) begin
        for (l = 0; l < 4; l = l + 1) begin
            stage[l*ST_W +: ST_W] = stage_fwd(stage_map[stage_slot[l*SLOT_W +: SLOT_W]],
                                              stage_slot[l*SLOT_W +: SLOT_W],
                                              wv3_valid_reg, wv3_slot_reg, wv3_stage_reg,
                                              land_add, land_armed, land_slot,
                                              wv2_valid, wv2_slot, wv2_stage,
                                              next_add, next_armed, next_slot);
        end
        for (l = 0; l < 5; l = l + 1) begin
            source[l*2 +: 2] = source_fwd(source_map[source_slot[l*SLOT_W +: SLOT_W]],
                                          source_slot[l*SLOT_W +: SLOT_W],
                                          source_wr_en, source_wr_slot, land_clear, land_slot);
        end
    end

    assign pair_ramping   = {ramping_map[{pair_row, 1'b1}], ramping_map[{pair_row, 1'b0}]};
    assign window_ramping = ramping_fwd(ramping_map[window_slot], window_slot,
                                        wv3_valid_reg, wv3_slot_reg, wv3_stage_reg,
                                        land_add, land_start, land_slot,
                                        wv2_valid, wv2_slot, wv2_stage,
                                        next_add, next_start, next_slot);

    // ========================================================================
    // Map updates
    // ========================================================================
    // Writers of one slot at one edge agree, so the writes of an edge are
    // merged with masks. The full bits of a limit copied at the fold follow
    // the other copy as it stands after the edge.
    wire [N_SLOTS-1:0] lane_vec [0:4];

    genvar w;
    generate
        for (w = 0; w < 5; w = w + 1) begin : g_full_vec
            assign lane_vec[w] = full_wr_valid[w] ? (slot_one << full_wr_slot[w*SLOT_W +: SLOT_W]) :
                                                    {N_SLOTS{1'b0}};
        end
    endgenerate

    reg [N_SLOTS-1:0] full_mask;
    reg [N_SLOTS-1:0] full_set0;
    reg [N_SLOTS-1:0] full_set1;
    reg               copy_hit;
    reg               copy_lane0;
    reg               copy_lane1;
    integer           k;

    always @(*) begin
        full_mask  = {N_SLOTS{1'b0}};
        full_set0  = {N_SLOTS{1'b0}};
        full_set1  = {N_SLOTS{1'b0}};
        copy_hit   = 1'b0;
        copy_lane0 = 1'b0;
        copy_lane1 = 1'b0;
        for (k = 0; k < 5; k = k + 1) begin
            full_mask = full_mask | lane_vec[k];
            full_set0 = full_set0 | (lane_vec[k] & {N_SLOTS{full_wr_val0[k]}});
            full_set1 = full_set1 | (lane_vec[k] & {N_SLOTS{full_wr_val1[k]}});
            if (full_wr_valid[k] && (full_wr_slot[k*SLOT_W +: SLOT_W] == land_slot)) begin
                copy_hit   = 1'b1;
                copy_lane0 = copy_lane0 | full_wr_val0[k];
                copy_lane1 = copy_lane1 | full_wr_val1[k];
            end
        end
    end

    wire [N_SLOTS-1:0] copy_vec   = land_copy_full ? (slot_one << land_slot) : {N_SLOTS{1'b0}};
    wire               copy_from0 = copy_hit ? copy_lane0 : full_map0[land_slot];
    wire               copy_from1 = copy_hit ? copy_lane1 : full_map1[land_slot];
    wire [N_SLOTS-1:0] copy_mask0 = land_copy ? {N_SLOTS{1'b0}} : copy_vec;
    wire [N_SLOTS-1:0] copy_mask1 = land_copy ? copy_vec : {N_SLOTS{1'b0}};

    // Stage and ramp flag writes of the entries that land
    wire [N_SLOTS-1:0] land_vec   = slot_one << land_slot;
    wire [N_SLOTS-1:0] walk_vec   = wv3_valid_reg ? (slot_one << wv3_slot_reg) : {N_SLOTS{1'b0}};
    wire [N_SLOTS-1:0] add_vec    = land_add ? land_vec : {N_SLOTS{1'b0}};
    wire [N_SLOTS-1:0] start_vec  = land_start ? land_vec : {N_SLOTS{1'b0}};
    wire [ST_W-1:0]    add_stage  = land_armed ? {ST_W{1'b0}} : STAGE_TOP;
    wire               walk_end   = (wv3_stage_reg == STAGE_TOP);

    wire [N_SLOTS-1:0] source_vec [0:2];

    generate
        for (w = 0; w < 3; w = w + 1) begin : g_source_vec
            assign source_vec[w] = source_wr_en[w] ?
                                   (slot_one << source_wr_slot[w*SLOT_W +: SLOT_W]) : {N_SLOTS{1'b0}};
        end
    endgenerate

    wire [N_SLOTS-1:0] clear_vec = land_clear ? land_vec : {N_SLOTS{1'b0}};
    integer            s;

    always @(posedge clk) begin
        if (rst) begin
            full_map0   <= {N_SLOTS{1'b0}};
            full_map1   <= {N_SLOTS{1'b0}};
            ramping_map <= {N_SLOTS{1'b0}};
        end else begin
            full_map0   <= (full_map0 & ~full_mask & ~copy_mask0) | full_set0 |
                           (copy_mask0 & {N_SLOTS{copy_from1}});
            full_map1   <= (full_map1 & ~full_mask & ~copy_mask1) | full_set1 |
                           (copy_mask1 & {N_SLOTS{copy_from0}});
            ramping_map <= (ramping_map & ~add_vec & ~(walk_end ? walk_vec : {N_SLOTS{1'b0}})) |
                           start_vec;
        end
    end

    always @(posedge clk) begin
        for (s = 0; s < N_SLOTS; s = s + 1) begin
            if (rst) begin
                stage_map[s]  <= STAGE_TOP;
                source_map[s] <= `STL_CONN_SRC_ZERO;
            end else begin
                if (add_vec[s]) begin
                    stage_map[s] <= add_stage;
                end else if (walk_vec[s]) begin
                    stage_map[s] <= wv3_stage_reg;
                end
                if (clear_vec[s]) begin
                    source_map[s] <= `STL_CONN_SRC_ZERO;
                end else if (source_vec[0][s]) begin
                    source_map[s] <= `STL_CONN_SRC_INC;
                end else if (source_vec[1][s]) begin
                    source_map[s] <= `STL_CONN_SRC_DEC;
                end else if (source_vec[2][s]) begin
                    source_map[s] <= `STL_CONN_SRC_SCAN;
                end
            end
        end
    end

    // Changes of the port lanes and the walker, with the bits before the edge
    wire [3:0]          chg_valid = full_wr_valid[3:0];
    wire [4*SLOT_W-1:0] chg_slot  = full_wr_slot[4*SLOT_W-1:0];
    reg  [3:0]          chg_old0;
    reg  [3:0]          chg_old1;

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            chg_old0[k] = full_map0[chg_slot[k*SLOT_W +: SLOT_W]];
            chg_old1[k] = full_map1[chg_slot[k*SLOT_W +: SLOT_W]];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            full_chg_valid <= 4'd0;
        end else begin
            full_chg_valid <= chg_valid;
        end
    end

    always @(posedge clk) begin
        full_chg_slot <= chg_slot;
        full_chg_old0 <= chg_old0;
        full_chg_old1 <= chg_old1;
    end

endmodule
