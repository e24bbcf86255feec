// ita_ram_rf_asap7: one-read one-write RAM of W x D built from tiles of the ASAP7
// fakeregfile macros (separate read and write clocks, write mask). Used by ita_ram_1r1w (both
// clocks the same), ita_ram_2c and ita_ram_1p under ITA_ASAP7 where the RAM map
// (ita_ram_map_pkg) puts the array into register files (synthesis only).
//
// Function: K = 2**PL words share one packed row of K * W bits (PL from the RAM map; K = 1
// for wide arrays); the packed array of D / K rows is cut into NW x ND tiles of the shape
// the RAM map picks. A write goes to one tile row with the write mask of its word; the upper
// write address bits select the written tile. A read reads one packed row of the tile that
// the upper read address bits select; the tile and the word in the row are selected after
// the macros by indexes registered in the read clock.
// Latency: one read-clock cycle, as the wrappers.
// Handshakes: none.
module ita_ram_rf_asap7 #(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 256,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input  logic          i_wclk,
    input  logic          i_we,
    input  logic [AW-1:0] i_waddr,
    input  logic [ W-1:0] i_wdata,
    input  logic          i_rclk,
    input  logic          i_re,
    input  logic [AW-1:0] i_raddr,
    output logic [ W-1:0] o_rdata
);

  import ita_ram_map_pkg::*;

  // Packing: K words of W bits per row, PD rows.
  localparam int unsigned PL = rf_pack_log(W, D);
  localparam int unsigned K = 1 << PL;
  localparam int unsigned PW = K * W;
  localparam int unsigned PD = (D + K - 1) / K;
  localparam int unsigned KW = (PL > 0) ? PL : 1;
  // Tiles: shape 0 = 32x46, 1 = 64x64, 2 = 128x64 (words x bits).
  localparam int unsigned SHAPE = rf_shape(PW, PD);
  localparam int unsigned MW = rf_w(SHAPE);
  localparam int unsigned MD = rf_d(SHAPE);
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned NW = (PW + MW - 1) / MW;
  localparam int unsigned ND = (PD + MD - 1) / MD;
  localparam int unsigned TW = (ND > 1) ? $clog2(ND) : 1;

  logic [AW-1:0] wrow;
  logic [AW-1:0] rrow;
  logic [NW*MW-1:0] wdata_pad;
  logic [NW*MW-1:0] wmask_pad;
  logic [TW-1:0] wtile;
  logic [TW-1:0] rtile;
  logic [TW-1:0] rd_tile_r;
  logic [KW-1:0] wsub;
  logic [KW-1:0] rsub;
  logic [KW-1:0] rd_sub_r;
  logic [ND-1:0][NW*MW-1:0] tile_rdata;
  logic [NW*MW-1:0] row_rdata;

  assign wrow = i_waddr >> PL;
  assign rrow = i_raddr >> PL;
  if (PL > 0) begin : g_pack
    assign wsub = i_waddr[PL-1:0];
    assign rsub = i_raddr[PL-1:0];
  end else begin : g_nopack
    assign wsub = '0;
    assign rsub = '0;
  end
  // The word is written at its place in the row; the write mask leaves the others.
  assign wdata_pad = (NW * MW)'({K{i_wdata}});
  assign wmask_pad = (NW * MW)'({W{1'b1}}) << (wsub * W);

  if (ND > 1) begin : g_sel
    assign wtile = TW'(wrow >> MAW);
    assign rtile = TW'(rrow >> MAW);
  end else begin : g_nosel
    assign wtile = '0;
    assign rtile = '0;
  end

  always_ff @(posedge i_rclk) begin
    if (i_re) begin
      rd_tile_r <= rtile;
      rd_sub_r  <= rsub;
    end
  end

  for (genvar d = 0; d < ND; d++) begin : g_depth
    for (genvar w = 0; w < NW; w++) begin : g_width
      logic wen;
      logic ren;
      assign wen = i_we && (wtile == TW'(d));
      assign ren = i_re && (rtile == TW'(d));
      if (SHAPE == 0) begin : g_m
        fakeregfile_32x46 u_macro (
            .wclk     (i_wclk),
            .wen_in   (wen),
            .waddr_in (MAW'(wrow)),
            .wdata_in (wdata_pad[w*MW+:MW]),
            .wmask_in (wmask_pad[w*MW+:MW]),
            .rclk     (i_rclk),
            .ren_in   (ren),
            .raddr_in (MAW'(rrow)),
            .rdata_out(tile_rdata[d][w*MW+:MW])
        );
      end else if (SHAPE == 1) begin : g_m
        fakeregfile_64x64 u_macro (
            .wclk     (i_wclk),
            .wen_in   (wen),
            .waddr_in (MAW'(wrow)),
            .wdata_in (wdata_pad[w*MW+:MW]),
            .wmask_in (wmask_pad[w*MW+:MW]),
            .rclk     (i_rclk),
            .ren_in   (ren),
            .raddr_in (MAW'(rrow)),
            .rdata_out(tile_rdata[d][w*MW+:MW])
        );
      end else begin : g_m
        fakeregfile_128x64 u_macro (
            .wclk     (i_wclk),
            .wen_in   (wen),
            .waddr_in (MAW'(wrow)),
            .wdata_in (wdata_pad[w*MW+:MW]),
            .wmask_in (wmask_pad[w*MW+:MW]),
            .rclk     (i_rclk),
            .ren_in   (ren),
            .raddr_in (MAW'(rrow)),
            .rdata_out(tile_rdata[d][w*MW+:MW])
        );
      end
    end
  end

  assign row_rdata = tile_rdata[rd_tile_r];
  assign o_rdata   = row_rdata[rd_sub_r*W+:W];

endmodule : ita_ram_rf_asap7
