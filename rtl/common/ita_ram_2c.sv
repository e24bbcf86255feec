// ita_ram_2c: dual-clock one-read one-write RAM, technology wrapper.
//
// Function: D words of W bits, written in the i_wclk domain and read in the i_rclk domain.
// Contents are not reset. The owner guarantees that a word is not read while it is written
// (a FIFO reads only entries whose write pointer has crossed).
// Latency: o_rdata holds the word one i_rclk cycle after i_re, until the next read.
// Synthesis: arrays above ita_common_pkg::RAM_FLOP_MAX_BITS (4,096 bits), and smaller ones
// that the RAM map (syn/ram) finds smaller in macro tiles than in flops, map to the
// platform's two-clock register-file macros; the others are flops.
// This body is the simulation model.
// Handshakes: none; one write per i_wclk cycle and one read per i_rclk cycle, never refused.
module ita_ram_2c
  import ita_common_pkg::*;
#(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 256,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    // Write port (write clock)
    input  logic          i_wclk,
    input  logic          i_we,
    input  logic [AW-1:0] i_waddr,
    input  logic [ W-1:0] i_wdata,
    // Read port (read clock)
    input  logic          i_rclk,
    input  logic          i_re,
    input  logic [AW-1:0] i_raddr,
    output logic [ W-1:0] o_rdata
);

  if (W < 1 || D < 2) begin : g_param_error
    $error("ita_ram_2c: W must be at least 1 and D at least 2");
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
        .i_wclk (i_wclk),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_rclk (i_rclk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );
  end else begin : g_flops
    logic [W-1:0] mem_r[D];
    logic [W-1:0] rdata_r;

    always_ff @(posedge i_wclk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_rclk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

  a_waddr_range :
  assert property (@(posedge i_wclk) i_we |-> (32'(i_waddr) < D))
  else $error("ita_ram_2c: write address %0d out of range %0d", i_waddr, D);
  a_raddr_range :
  assert property (@(posedge i_rclk) i_re |-> (32'(i_raddr) < D))
  else $error("ita_ram_2c: read address %0d out of range %0d", i_raddr, D);

endmodule : ita_ram_2c
