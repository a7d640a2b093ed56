// ============================================================================
// stl_replay_tb.sv : port trace replay on a netlist of stl_top
// ============================================================================
`timescale 1ns / 1ps
`include "stl_defs.vh"

module stl_replay_tb;

    localparam REPORT_LIMIT = 20;

    // ------------------------------------------------------------------------
    // Ports of the netlist
    // ------------------------------------------------------------------------
    reg                         clk;
    reg                         rst;
    reg                         s_axil_awvalid;
    reg  [`STL_AXIL_ADDR_W-1:0] s_axil_awaddr;
    reg  [2:0]                  s_axil_awprot;
    reg                         s_axil_wvalid;
    reg  [31:0]                 s_axil_wdata;
    reg  [3:0]                  s_axil_wstrb;
    reg                         s_axil_bready;
    reg                         s_axil_arvalid;
    reg  [`STL_AXIL_ADDR_W-1:0] s_axil_araddr;
    reg  [2:0]                  s_axil_arprot;
    reg                         s_axil_rready;
    reg                         s_lookup_tvalid;
    reg  [`STL_LK_W-1:0]        s_lookup_tdata;
    reg                         m_decision_tready;
    reg                         s_tel_tvalid;
    reg  [`STL_TEL_W-1:0]       s_tel_tdata;
    reg                         m_event_tready;
    reg                         m_sync_tready;
    reg                         s_sync_tvalid;
    reg  [`STL_SYNC_W-1:0]      s_sync_tdata;

    wire                        s_axil_awready;
    wire                        s_axil_wready;
    wire                        s_axil_bvalid;
    wire [1:0]                  s_axil_bresp;
    wire                        s_axil_arready;
    wire                        s_axil_rvalid;
    wire [31:0]                 s_axil_rdata;
    wire [1:0]                  s_axil_rresp;
    wire                        s_lookup_tready;
    wire                        m_decision_tvalid;
    wire [`STL_DEC_W-1:0]       m_decision_tdata;
    wire                        s_tel_tready;
    wire                        m_event_tvalid;
    wire [`STL_EV_W-1:0]        m_event_tdata;
    wire                        m_sync_tvalid;
    wire [`STL_SYNC_W-1:0]      m_sync_tdata;
    wire                        s_sync_tready;

    stl_top dut (
        .clk               (clk),
        .rst               (rst),
        .s_axil_awvalid    (s_axil_awvalid),
        .s_axil_awready    (s_axil_awready),
        .s_axil_awaddr     (s_axil_awaddr),
        .s_axil_awprot     (s_axil_awprot),
        .s_axil_wvalid     (s_axil_wvalid),
        .s_axil_wready     (s_axil_wready),
        .s_axil_wdata      (s_axil_wdata),
        .s_axil_wstrb      (s_axil_wstrb),
        .s_axil_bvalid     (s_axil_bvalid),
        .s_axil_bready     (s_axil_bready),
        .s_axil_bresp      (s_axil_bresp),
        .s_axil_arvalid    (s_axil_arvalid),
        .s_axil_arready    (s_axil_arready),
        .s_axil_araddr     (s_axil_araddr),
        .s_axil_arprot     (s_axil_arprot),
        .s_axil_rvalid     (s_axil_rvalid),
        .s_axil_rready     (s_axil_rready),
        .s_axil_rdata      (s_axil_rdata),
        .s_axil_rresp      (s_axil_rresp),
        .s_lookup_tvalid   (s_lookup_tvalid),
        .s_lookup_tready   (s_lookup_tready),
        .s_lookup_tdata    (s_lookup_tdata),
        .m_decision_tvalid (m_decision_tvalid),
        .m_decision_tready (m_decision_tready),
        .m_decision_tdata  (m_decision_tdata),
        .s_tel_tvalid      (s_tel_tvalid),
        .s_tel_tready      (s_tel_tready),
        .s_tel_tdata       (s_tel_tdata),
        .m_event_tvalid    (m_event_tvalid),
        .m_event_tready    (m_event_tready),
        .m_event_tdata     (m_event_tdata),
        .m_sync_tvalid     (m_sync_tvalid),
        .m_sync_tready     (m_sync_tready),
        .m_sync_tdata      (m_sync_tdata),
        .s_sync_tvalid     (s_sync_tvalid),
        .s_sync_tready     (s_sync_tready),
        .s_sync_tdata      (s_sync_tdata)
    );

    // ------------------------------------------------------------------------
    // Outputs of the RTL run
    // ------------------------------------------------------------------------
    reg                         exp_awready;
    reg                         exp_wready;
    reg                         exp_bvalid;
    reg  [1:0]                  exp_bresp;
    reg                         exp_arready;
    reg                         exp_rvalid;
    reg  [31:0]                 exp_rdata;
    reg  [1:0]                  exp_rresp;
    reg                         exp_lookup_tready;
    reg                         exp_decision_tvalid;
    reg  [`STL_DEC_W-1:0]       exp_decision_tdata;
    reg                         exp_tel_tready;
    reg                         exp_event_tvalid;
    reg  [`STL_EV_W-1:0]        exp_event_tdata;
    reg                         exp_sync_tvalid;
    reg  [`STL_SYNC_W-1:0]      exp_sync_tdata;
    reg                         exp_sync_tready;

    integer clock_count;
    integer mismatches;

    // A bit that the RTL run left unknown is not compared. A data word is
    // compared only while the RTL run had its valid high.
    task automatic compare(input string name, input logic [255:0] actual, input logic [255:0] expected,
                           input bit enable);
        if (enable && (actual ==? expected) !== 1'b1) begin
            mismatches = mismatches + 1;
            if (mismatches <= REPORT_LIMIT) begin
                $display("replay: clock %0d %s is %h, RTL %h", clock_count, name, actual, expected);
            end
        end
    endtask

    // ------------------------------------------------------------------------
    // Replay
    // ------------------------------------------------------------------------
    // Each trace line holds the ports just before one rising edge: inputs are
    // applied with the clock low, outputs are compared, then the edge comes.
    // The clock runs at the 1,739 ps of the constraints, so the recorded
    // activity is the activity at 575 MHz.
    string  path;
    integer file;
    integer fields;

    initial begin
        clk         = 1'b0;
        clock_count = 0;
        mismatches  = 0;
        if (!$value$plusargs("trace=%s", path)) begin
            $fatal(1, "replay: no +trace=FILE");
        end
        file = $fopen(path, "r");
        if (file == 0) begin
            $fatal(1, "replay: cannot open %s", path);
        end

        while (!$feof(file)) begin
            fields = $fscanf(file, "%b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b ",
                             rst, s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid,
                             s_axil_wdata, s_axil_wstrb, s_axil_bready, s_axil_arvalid,
                             s_axil_araddr, s_axil_arprot, s_axil_rready, s_lookup_tvalid,
                             s_lookup_tdata, m_decision_tready, s_tel_tvalid, s_tel_tdata,
                             m_event_tready);
            if (fields <= 0) begin
                break;
            end
            fields += $fscanf(file, "%b %b %b ", m_sync_tready, s_sync_tvalid, s_sync_tdata);
            fields += $fscanf(file, "%b %b %b %b %b %b %b %b %b %b %b %b %b %b ",
                              exp_awready, exp_wready, exp_bvalid, exp_bresp, exp_arready,
                              exp_rvalid, exp_rdata, exp_rresp, exp_lookup_tready,
                              exp_decision_tvalid, exp_decision_tdata, exp_tel_tready,
                              exp_event_tvalid, exp_event_tdata);
            fields += $fscanf(file, "%b %b %b\n", exp_sync_tvalid, exp_sync_tdata, exp_sync_tready);
            if (fields != 38) begin
                $fatal(1, "replay: line %0d of %s holds %0d fields, not 38", clock_count + 1, path, fields);
            end
            clock_count = clock_count + 1;

            #0.435;
            compare("s_axil_awready", s_axil_awready, exp_awready, 1'b1);
            compare("s_axil_wready", s_axil_wready, exp_wready, 1'b1);
            compare("s_axil_bvalid", s_axil_bvalid, exp_bvalid, 1'b1);
            compare("s_axil_bresp", s_axil_bresp, exp_bresp, 1'b1);
            compare("s_axil_arready", s_axil_arready, exp_arready, 1'b1);
            compare("s_axil_rvalid", s_axil_rvalid, exp_rvalid, 1'b1);
            compare("s_axil_rdata", s_axil_rdata, exp_rdata, exp_rvalid === 1'b1);
            compare("s_axil_rresp", s_axil_rresp, exp_rresp, 1'b1);
            compare("s_lookup_tready", s_lookup_tready, exp_lookup_tready, 1'b1);
            compare("m_decision_tvalid", m_decision_tvalid, exp_decision_tvalid, 1'b1);
            compare("m_decision_tdata", m_decision_tdata, exp_decision_tdata, exp_decision_tvalid === 1'b1);
            compare("s_tel_tready", s_tel_tready, exp_tel_tready, 1'b1);
            compare("m_event_tvalid", m_event_tvalid, exp_event_tvalid, 1'b1);
            compare("m_event_tdata", m_event_tdata, exp_event_tdata, exp_event_tvalid === 1'b1);
            compare("m_sync_tvalid", m_sync_tvalid, exp_sync_tvalid, 1'b1);
            compare("m_sync_tdata", m_sync_tdata, exp_sync_tdata, exp_sync_tvalid === 1'b1);
            compare("s_sync_tready", s_sync_tready, exp_sync_tready, 1'b1);

            #0.434 clk = 1'b1;
            #0.870 clk = 1'b0;
        end

        $display("replay: %0d clocks, %0d mismatches", clock_count, mismatches);
        if (clock_count == 0) begin
            $fatal(1, "replay: %s holds no clocks", path);
        end
        if (mismatches != 0) begin
            $fatal(1, "replay: the netlist differs from the RTL run");
        end
        $finish;
    end

endmodule
