// ita_fakeram_model: behavioural model of an ASAP7 fakeram7 one-port macro, written for this
// project (the platform ships none). Read when ce_in & !we_in: rd_out changes after the
// clock edge and holds until the next read. Write when ce_in & we_in.
module ita_fakeram_model #(
    parameter integer W = 32,
    parameter integer D = 256,
    parameter integer AW = 8
) (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [AW-1:0] addr_in,
    input  wire [ W-1:0] wd_in,
    output reg  [ W-1:0] rd_out
);
  reg [W-1:0] mem[0:D-1];
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule
