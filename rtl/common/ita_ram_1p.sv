// ita_ram_1p: synchronous one-port RAM, technology wrapper.
//
// Function: D words of W bits, one access per cycle: write when i_ce & i_we, read when
// i_ce & !i_we. Contents are not reset (the owning unit clears them by a sweep).
// Latency: o_rdata holds the word read one cycle after the read; it keeps its value until the
// next read (a write does not change o_rdata).
// Synthesis: arrays above ita_common_pkg::RAM_FLOP_MAX_BITS (4,096 bits) map to the
// platform's one-port macros, smaller ones to its register-file macros where the RAM map
// (syn/ram) finds them smaller than flops, else to flops.
// This body is the simulation model and the flop implementation.
// Handshakes: none; one access per cycle, never refused.
module ita_ram_1p
  import ita_common_pkg::*;
#(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 256,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input  logic          i_clk,
    // Access port
    input  logic          i_ce,
    input  logic          i_we,
    input  logic [AW-1:0] i_addr,
    input  logic [ W-1:0] i_wdata,
    output logic [ W-1:0] o_rdata
);

  if (W < 1 || D < 2) begin : g_param_error
    $error("ita_ram_1p: W must be at least 1 and D at least 2");
  end

`ifdef ITA_ASAP7
  // Synthesis for the ASAP7 flow: arrays above RAM_FLOP_MAX_BITS become one-port macro
  // tiles; smaller ones go into register-file tiles where the RAM map finds them smaller
  // than flops (ita_ram_map_pkg, syn/ram).
  localparam bit USE_MACRO = (W * D > RAM_FLOP_MAX_BITS);
  localparam bit USE_RF = !USE_MACRO && ita_ram_map_pkg::use_rf(W, D);
`else
  localparam bit USE_MACRO = 1'b0;
  localparam bit USE_RF = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    ita_ram_1p_asap7 #(
        .W(W),
        .D(D)
    ) u_tiles (
        .i_clk  (i_clk),
        .i_ce   (i_ce),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else if (USE_RF) begin : g_rf
    // One port on a one-read one-write tile: the access is a write or a read of one address.
    ita_ram_rf_asap7 #(
        .W(W),
        .D(D)
    ) u_tiles (
        .i_wclk (i_clk),
        .i_we   (i_ce & i_we),
        .i_waddr(i_addr),
        .i_wdata(i_wdata),
        .i_rclk (i_clk),
        .i_re   (i_ce & ~i_we),
        .i_raddr(i_addr),
        .o_rdata(o_rdata)
    );
  end else begin : g_flops
    logic [W-1:0] mem_r[D];
    logic [W-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // An access outside the array is a defect of the owning unit.
  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> (32'(i_addr) < D))
  else $error("ita_ram_1p: address %0d out of range %0d", i_addr, D);

endmodule : ita_ram_1p
