// Named ASAP7 one-port macro models (gate-level simulation only), each an instance of

// ita_fakeram_model with the macro's shape. Written for this project, one per shape the RAM map uses.

module fakeram7_256x256 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [ 7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  ita_fakeram_model #(.W(256), .D(256), .AW(8)) u_model (.*);
endmodule

module fakeram7_64x256 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [ 5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  ita_fakeram_model #(.W(256), .D(64), .AW(6)) u_model (.*);
endmodule

module fakeram7_2048x39 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [10:0] addr_in,
    input  wire [ 38:0] wd_in,
    output wire [ 38:0] rd_out
);
  ita_fakeram_model #(.W(39), .D(2048), .AW(11)) u_model (.*);
endmodule

module fakeram7_256x32 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [ 7:0] addr_in,
    input  wire [ 31:0] wd_in,
    output wire [ 31:0] rd_out
);
  ita_fakeram_model #(.W(32), .D(256), .AW(8)) u_model (.*);
endmodule

module fakeram7_128x64 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [ 6:0] addr_in,
    input  wire [ 63:0] wd_in,
    output wire [ 63:0] rd_out
);
  ita_fakeram_model #(.W(64), .D(128), .AW(7)) u_model (.*);
endmodule
