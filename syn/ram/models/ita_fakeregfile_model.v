// ita_fakeregfile_model: behavioural model of an ASAP7 fakeregfile macro (one read port,
// one write port, separate clocks, write mask), written for this project (the platform ships
// none). A read of the word written on the same edge returns the old word.
module ita_fakeregfile_model #(
    parameter integer W = 64,
    parameter integer D = 128,
    parameter integer AW = 7
) (
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [AW-1:0] waddr_in,
    input  wire [ W-1:0] wdata_in,
    input  wire [ W-1:0] wmask_in,
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [AW-1:0] raddr_in,
    output reg  [ W-1:0] rdata_out
);
  reg [W-1:0] mem[0:D-1];
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule
