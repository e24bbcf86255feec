// ita_ram_rf_asap7: one-read one-write RAM of W x D built from tiles of the ASAP7
// fakeregfile macros (separate read and write clocks, write mask held all ones). Used by
// ita_ram_1r1w (both clocks the same) and ita_ram_2c under ITA_ASAP7 for arrays above
// 4,096 bits (synthesis only).
//
// Function: NW x ND tiles of one shape (32x46, 64x64 or 128x64 words x bits) chosen from W
// and D; the upper write address bits select the written tile, the upper read address bits
// the read tile, whose data is selected by a tile index registered in the read clock.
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

  // Macro shapes: 0 = 32x46, 1 = 64x64, 2 = 128x64.
  localparam int unsigned SHAPE = (W <= 46 && D <= 32) ? 0 : (D <= 64) ? 1 : 2;
  localparam int unsigned MW = (SHAPE == 0) ? 46 : 64;
  localparam int unsigned MD = (SHAPE == 0) ? 32 : (SHAPE == 1) ? 64 : 128;
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned NW = (W + MW - 1) / MW;
  localparam int unsigned ND = (D + MD - 1) / MD;
  localparam int unsigned TW = (ND > 1) ? $clog2(ND) : 1;

  logic [NW*MW-1:0] wdata_pad;
  logic [TW-1:0] wtile;
  logic [TW-1:0] rtile;
  logic [TW-1:0] rd_tile_r;
  logic [ND-1:0][NW*MW-1:0] tile_rdata;

  assign wdata_pad = (NW * MW)'(i_wdata);
  if (ND > 1) begin : g_sel
    assign wtile = TW'(i_waddr >> MAW);
    assign rtile = TW'(i_raddr >> MAW);
  end else begin : g_nosel
    assign wtile = '0;
    assign rtile = '0;
  end

  always_ff @(posedge i_rclk) begin
    if (i_re) begin
      rd_tile_r <= rtile;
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
            .waddr_in (MAW'(i_waddr)),
            .wdata_in (wdata_pad[w*MW+:MW]),
            .wmask_in ({MW{1'b1}}),
            .rclk     (i_rclk),
            .ren_in   (ren),
            .raddr_in (MAW'(i_raddr)),
            .rdata_out(tile_rdata[d][w*MW+:MW])
        );
      end else if (SHAPE == 1) begin : g_m
        fakeregfile_64x64 u_macro (
            .wclk     (i_wclk),
            .wen_in   (wen),
            .waddr_in (MAW'(i_waddr)),
            .wdata_in (wdata_pad[w*MW+:MW]),
            .wmask_in ({MW{1'b1}}),
            .rclk     (i_rclk),
            .ren_in   (ren),
            .raddr_in (MAW'(i_raddr)),
            .rdata_out(tile_rdata[d][w*MW+:MW])
        );
      end else begin : g_m
        fakeregfile_128x64 u_macro (
            .wclk     (i_wclk),
            .wen_in   (wen),
            .waddr_in (MAW'(i_waddr)),
            .wdata_in (wdata_pad[w*MW+:MW]),
            .wmask_in ({MW{1'b1}}),
            .rclk     (i_rclk),
            .ren_in   (ren),
            .raddr_in (MAW'(i_raddr)),
            .rdata_out(tile_rdata[d][w*MW+:MW])
        );
      end
    end
  end

  assign o_rdata = W'(tile_rdata[rd_tile_r]);

endmodule : ita_ram_rf_asap7
