// ============================================================================
// fakeregfile_ports.v : port declarations of the ASAP7 register-file macros
// ============================================================================

// ----------------------------------------------------------------------------
// 128 words of 64 bits
// ----------------------------------------------------------------------------
module fakeregfile_128x64 (
    output wire [63:0] rdata_out,
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [6:0]  raddr_in,
    input  wire [6:0]  waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
endmodule

// ----------------------------------------------------------------------------
// 64 words of 64 bits
// ----------------------------------------------------------------------------
module fakeregfile_64x64 (
    output wire [63:0] rdata_out,
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [5:0]  raddr_in,
    input  wire [5:0]  waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);
endmodule

// ----------------------------------------------------------------------------
// 32 words of 46 bits
// ----------------------------------------------------------------------------
module fakeregfile_32x46 (
    output wire [45:0] rdata_out,
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [4:0]  raddr_in,
    input  wire [4:0]  waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
endmodule
