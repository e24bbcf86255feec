// Named ASAP7 register-file macro models (gate-level simulation only), each an instance of

// ita_fakeregfile_model with the macro's shape.

module fakeregfile_32x46 (
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [ 45:0] wdata_in,
    input  wire [ 45:0] wmask_in,
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [ 45:0] rdata_out
);
  ita_fakeregfile_model #(.W(46), .D(32), .AW(5)) u_model (.*);
endmodule

module fakeregfile_64x64 (
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [ 63:0] wdata_in,
    input  wire [ 63:0] wmask_in,
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [ 63:0] rdata_out
);
  ita_fakeregfile_model #(.W(64), .D(64), .AW(6)) u_model (.*);
endmodule

module fakeregfile_128x64 (
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [ 63:0] wdata_in,
    input  wire [ 63:0] wmask_in,
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [ 63:0] rdata_out
);
  ita_fakeregfile_model #(.W(64), .D(128), .AW(7)) u_model (.*);
endmodule
