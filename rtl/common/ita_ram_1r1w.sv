// ita_ram_1r1w: synchronous one-read one-write RAM in one clock, technology wrapper.
//
// Function: D words of W bits; one read (i_re, i_raddr) and one write (i_we, i_waddr,
// i_wdata) per cycle. Contents are not reset (the owning unit clears them by a sweep).
// Latency: o_rdata holds the word one cycle after i_re and keeps it until the next read.
// Hazard: a read of the address written in the same cycle returns the OLD word; a unit that
// needs the new one forwards it itself.
// Synthesis: arrays above ita_common_pkg::RAM_FLOP_MAX_BITS (4,096 bits), and smaller ones
// that the RAM map (syn/ram) finds smaller in macro tiles than in flops, map to the
// platform's macros; the others are flops.
// This body is the simulation model and the flop implementation.
// Handshakes: none; one read and one write per cycle, never refused.
module ita_ram_1r1w
  import ita_common_pkg::*;
#(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 256,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input  logic          i_clk,
    // Read port
    input  logic          i_re,
    input  logic [AW-1:0] i_raddr,
    output logic [ W-1:0] o_rdata,
    // Write port
    input  logic          i_we,
    input  logic [AW-1:0] i_waddr,
    input  logic [ W-1:0] i_wdata
);

  if (W < 1 || D < 2) begin : g_param_error
    $error("ita_ram_1r1w: W must be at least 1 and D at least 2");
  end

`ifdef ITA_ASAP7
  // Synthesis for the ASAP7 flow: arrays above RAM_FLOP_MAX_BITS, and smaller ones that the
  // RAM map finds smaller in register-file tiles than in flops (ita_ram_map_pkg, syn/ram),
  // become macro tiles.
  localparam bit USE_MACRO = ita_ram_map_pkg::use_rf(W, D);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    ita_ram_rf_asap7 #(
        .W(W),
        .D(D)
    ) u_tiles (
        .i_wclk (i_clk),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_rclk (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );
  end else begin : g_flops
    logic [W-1:0] mem_r[D];
    logic [W-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read before write: the read samples the array as it was before this cycle's write.
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < D))
  else $error("ita_ram_1r1w: read address %0d out of range %0d", i_raddr, D);
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < D))
  else $error("ita_ram_1r1w: write address %0d out of range %0d", i_waddr, D);

endmodule : ita_ram_1r1w
