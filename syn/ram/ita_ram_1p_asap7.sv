// ita_ram_1p_asap7: one-port RAM of W x D built from tiles of the ASAP7 fakeram7 one-port
// macros. Used by ita_ram_1p under ITA_ASAP7 for arrays above 4,096 bits (synthesis only).
//
// Function: the array is cut into NW x ND tiles of one macro shape (MW bits x MD words),
// chosen by ita_ram_map_pkg::m1p_shape() (least tile area, halo included); the upper
// address bits select a depth tile, whose chip enable alone
// is raised; the read data of the tile read last is selected by a registered tile index.
// Latency: as ita_ram_1p, one cycle; o_rdata holds until the next read.
// Handshakes: none.
module ita_ram_1p_asap7 #(
    parameter int unsigned W  = 32,
    parameter int unsigned D  = 256,
    parameter int unsigned AW = (D > 1) ? $clog2(D) : 1
) (
    input  logic          i_clk,
    input  logic          i_ce,
    input  logic          i_we,
    input  logic [AW-1:0] i_addr,
    input  logic [ W-1:0] i_wdata,
    output logic [ W-1:0] o_rdata
);

  // Macro shapes: 0 = 256x256, 1 = 64x256, 2 = 2048x39, 3 = 256x32, 4 = 128x64; the one whose
  // tiles take the least area with their placement halo (ita_ram_map_pkg::m1p_shape).
  localparam int unsigned SHAPE = ita_ram_map_pkg::m1p_shape(W, D);
  localparam int unsigned MW = ita_ram_map_pkg::m1p_w(SHAPE);
  localparam int unsigned MD = ita_ram_map_pkg::m1p_d(SHAPE);
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned NW = (W + MW - 1) / MW;
  localparam int unsigned ND = (D + MD - 1) / MD;
  localparam int unsigned TW = (ND > 1) ? $clog2(ND) : 1;

  logic [NW*MW-1:0] wdata_pad;
  logic [MAW-1:0] tile_addr;
  logic [TW-1:0] tile_sel;
  logic [TW-1:0] rd_tile_r;
  logic [ND-1:0][NW*MW-1:0] tile_rdata;

  assign wdata_pad = (NW * MW)'(i_wdata);
  assign tile_addr = MAW'(i_addr);
  if (ND > 1) begin : g_sel
    assign tile_sel = TW'(i_addr >> MAW);
  end else begin : g_nosel
    assign tile_sel = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      rd_tile_r <= tile_sel;
    end
  end

  for (genvar d = 0; d < ND; d++) begin : g_depth
    for (genvar w = 0; w < NW; w++) begin : g_width
      logic ce;
      assign ce = i_ce && (tile_sel == TW'(d));
      if (SHAPE == 0) begin : g_m
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*MW+:MW]),
            .rd_out (tile_rdata[d][w*MW+:MW])
        );
      end else if (SHAPE == 1) begin : g_m
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*MW+:MW]),
            .rd_out (tile_rdata[d][w*MW+:MW])
        );
      end else if (SHAPE == 2) begin : g_m
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*MW+:MW]),
            .rd_out (tile_rdata[d][w*MW+:MW])
        );
      end else if (SHAPE == 3) begin : g_m
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*MW+:MW]),
            .rd_out (tile_rdata[d][w*MW+:MW])
        );
      end else begin : g_m
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (ce),
            .we_in  (i_we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[w*MW+:MW]),
            .rd_out (tile_rdata[d][w*MW+:MW])
        );
      end
    end
  end

  assign o_rdata = W'(tile_rdata[rd_tile_r]);

endmodule : ita_ram_1p_asap7
