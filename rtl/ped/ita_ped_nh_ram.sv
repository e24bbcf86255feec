// ita_ped_nh_ram: one half of the next-hop rewrite table (TBL_PED_NHOP), a one-read
// one-write RAM of W x D bits behind the common RAM wrapper.
//
// Function: a small table (at most RAM_FLOP_MAX_BITS bits, the arrays the RAM wrapper may
// keep in flops) is split at a multiple of LANE_W bits, the width of the narrowest
// register-file tile of the platform: the lane part and the rest are two ita_ram_1r1w, read
// and written together with the same address, so that the lane part has the shape that the
// synthesis RAM map puts into register-file tiles where they are smaller than flops, and the
// rest (fewer than LANE_W bits) stays in flops. A larger table is one ita_ram_1r1w, which
// maps to macros whatever its width. Simulation sees one W-bit RAM either way.
// Latency: that of ita_ram_1r1w (read data in the cycle after i_re).
// Handshakes: none.
module ita_ped_nh_ram
  import ita_common_pkg::*;
#(
    parameter int unsigned W = 97,
    parameter int unsigned D = 16,
    parameter int unsigned LANE_W = 46,
    localparam int unsigned AW = (D > 1) ? $clog2(D) : 1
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

  localparam bit SPLIT = (W * D <= RAM_FLOP_MAX_BITS) && (W > LANE_W) && (W % LANE_W != 0);
  localparam int unsigned W_LO = SPLIT ? (W / LANE_W) * LANE_W : W;

  if (W < 1 || D < 2 || LANE_W < 1) begin : g_param_error
    $error("ita_ped_nh_ram: W, LANE_W at least 1, D at least 2");
  end

  ita_ram_1r1w #(
      .W(W_LO),
      .D(D)
  ) u_lo (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata[W_LO-1:0]),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata[W_LO-1:0])
  );

  if (SPLIT) begin : g_hi
    ita_ram_1r1w #(
        .W(W - W_LO),
        .D(D)
    ) u_hi (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata[W-1:W_LO]),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata[W-1:W_LO])
    );
  end

endmodule : ita_ped_nh_ram
