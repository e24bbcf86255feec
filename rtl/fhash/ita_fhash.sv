// ita_fhash: flow hash: one 32-bit hash per use (ECMP, LAG, VXLAN source port) of every
// frame, from its parse result, ingress port and ingress VID.
//
// Function: the message of the frame's fields (absent headers zero); the three source and
// destination pairs ordered; each field's CRC-32 and CRC-16 contribution (per CRC bit the XOR
// of the field's bits in a constant row, ita_fhash_pkg), and those of the ordered pairs; per
// use the XOR of the contributions its configuration selects (fields, symmetric,
// polynomial), then the seeded mixing steps. Configuration registers and their table access: ita_fhash_ta
// (specification chapter "Flow hash").
// Latency: FHASH_LATENCY = 8 cycles, fixed: frame in cycle 0, fields registered, pairs
// ordered in cycle 1, contributions in cycle 2, selection (configuration sampled) in cycle 3,
// mixing in cycles 4 to 6, output register in cycle 7, o_res valid in cycle 8. One frame per
// cycle, never a stall.
// Handshakes: none on the hash path.
module ita_fhash
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_fhash_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Frame (resolver stage 1) and its hashes (FHASH_LATENCY cycles later)
    input  logic          i_lkp_vld,
    input  parse_result_t i_lkp_res,
    input  port_t         i_lkp_port,
    input  vid_t          i_lkp_vid,
    output fhash_result_t o_res,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp
);

  localparam int unsigned N = FH_MSG_W;
  localparam int unsigned F = FH_FIELDS;
  localparam int unsigned NC = F + 2 * FH_PAIRS;  // contributions: fields, ordered pairs
  localparam fh_rows32_t ROWS32 = fh_rows32();
  localparam fh_rows16_t ROWS16 = fh_rows16();

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_fhash: configuration fails cfg_check");
  end
  if (FHASH_LATENCY != 8 || fh_lsb(FHF_PORT) + fh_width(FHF_PORT) != N) begin : g_lat_error
    $error("ita_fhash: pipeline stages or message layout inconsistent");
  end

  // Field of contribution c: c < F field c; F + 2i the source, F + 2i + 1 the destination
  // field of pair i.
  function automatic int unsigned con_field(int unsigned c);
    if (c < F) begin
      return c;
    end
    return ((c - F) % 2 == 0) ? fh_pair_src((c - F) / 2) : fh_pair_dst((c - F) / 2);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Valid pipeline (index = cycle)
  // -----------------------------------------------------------------------------------------
  logic [FHASH_LATENCY-1:1] vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= {vld_r[FHASH_LATENCY-2:1], i_lkp_vld};
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cycle 0: message; cycle 1: pairs ordered into the ordered message (pair fields only)
  // -----------------------------------------------------------------------------------------
  logic [N-1:0] msg1_r;
  logic [N-1:0] msg2_r;
  logic [N-1:0] ord;
  logic [N-1:0] ord2_r;

  always_ff @(posedge i_clk) begin
    if (i_lkp_vld) begin
      msg1_r <= fh_message(i_lkp_res, i_lkp_port, i_lkp_vid);
    end
  end

  for (genvar i = 0; i < FH_PAIRS; i++) begin : g_pair
    localparam int unsigned SL = fh_lsb(fh_pair_src(i));
    localparam int unsigned DL = fh_lsb(fh_pair_dst(i));
    localparam int unsigned W = fh_width(fh_pair_src(i));
    logic [W-1:0] src;
    logic [W-1:0] dst;
    logic         swap;

    assign src        = msg1_r[SL+:W];
    assign dst        = msg1_r[DL+:W];
    assign swap       = src > dst;
    assign ord[SL+:W] = swap ? dst : src;
    assign ord[DL+:W] = swap ? src : dst;
  end

  // Bits of the ordered message outside the pairs are zero.
  for (genvar f = 0; f < F; f++) begin : g_ord_zero
    localparam int unsigned L = fh_lsb(f);
    localparam int unsigned W = fh_width(f);
    if (f != FHF_MAC_SA && f != FHF_MAC_DA && f != FHF_IP_SRC && f != FHF_IP_DST &&
        f != FHF_L4_SPORT && f != FHF_L4_DPORT) begin : g_zero
      assign ord[L+:W] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (vld_r[1]) begin
      msg2_r <= msg1_r;
      ord2_r <= ord;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cycle 2: contributions, bit j = XOR of the message bits of the field in CRC row j. c < F:
  // field c of the message; F + 2i, F + 2i + 1: the source and destination places of pair i
  // in the ordered message.
  // -----------------------------------------------------------------------------------------
  logic [NC-1:0][31:0] con32_r;
  logic [NC-1:0][15:0] con16_r;

  for (genvar c = 0; c < NC; c++) begin : g_con
    localparam logic [N-1:0] FM = fh_fmask(con_field(c));
    logic [N-1:0] src_msg;

    assign src_msg = (c < F) ? msg2_r : ord2_r;

    for (genvar j = 0; j < 32; j++) begin : g_b32
      localparam logic [N-1:0] M = ROWS32[j] & FM;

      always_ff @(posedge i_clk) begin
        if (vld_r[2]) begin
          con32_r[c][j] <= ^(src_msg & M);
        end
      end
    end

    for (genvar j = 0; j < 16; j++) begin : g_b16
      localparam logic [N-1:0] M = ROWS16[j] & FM;

      always_ff @(posedge i_clk) begin
        if (vld_r[2]) begin
          con16_r[c][j] <= ^(src_msg & M);
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Cycle 3: per use, selection; cycles 4 to 6: mixing; cycle 7: output register
  // -----------------------------------------------------------------------------------------
  fh_cfg_t [FH_USES-1:0] cfg;

  // Contribution index of field f for a use: the ordered pair's where the use is symmetric.
  function automatic int unsigned sym_con(int unsigned f);
    int unsigned c;
    c = f;
    for (int unsigned i = 0; i < FH_PAIRS; i++) begin
      if (f == fh_pair_src(i)) begin
        c = F + 2 * i;
      end
      if (f == fh_pair_dst(i)) begin
        c = F + 2 * i + 1;
      end
    end
    return c;
  endfunction

  logic [FH_USES-1:0][FH_HASH_W-1:0] hash;

  for (genvar u = 0; u < FH_USES; u++) begin : g_use
    logic [31:0] crc32;
    logic [15:0] crc16;
    logic [31:0] crc4_r;
    logic [31:0] seed4_r;
    logic [31:0] m1_r;
    logic [31:0] seed5_r;
    logic [31:0] m3_r;
    logic [31:0] h_r;
    logic [31:0] out_r;

    always_comb begin
      crc32 = '0;
      crc16 = '0;
      for (int unsigned f = 0; f < F; f++) begin
        if (cfg[u].sel[f]) begin
          crc32 ^= cfg[u].sym ? con32_r[sym_con(f)] : con32_r[f];
          crc16 ^= cfg[u].sym ? con16_r[sym_con(f)] : con16_r[f];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (vld_r[3]) begin
        crc4_r  <= cfg[u].poly ? {16'd0, crc16} : crc32;
        seed4_r <= cfg[u].seed;
      end
      if (vld_r[4]) begin
        m1_r    <= fh_mix1(crc4_r, seed4_r);
        seed5_r <= seed4_r;
      end
      if (vld_r[5]) begin
        m3_r <= fh_mix2(m1_r, seed5_r);
      end
      if (vld_r[6]) begin
        h_r <= fh_mix3(m3_r);
      end
      if (vld_r[7]) begin
        out_r <= h_r;
      end
    end

    assign hash[u] = out_r;

    // A CRC-16 use's CRC is below 2^16 (its upper half is zero).
    logic poly4_r;

    always_ff @(posedge i_clk) begin
      if (vld_r[3]) begin
        poly4_r <= cfg[u].poly;
      end
    end

    a_crc16_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_r[4] && poly4_r |-> crc4_r[31:16] == '0)
    else $error("ita_fhash: CRC-16 of use %0d wider than 16 bits", u);
  end

  logic res_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_vld_r <= 1'b0;
    end else begin
      res_vld_r <= vld_r[7];
    end
  end

  assign o_res = res_vld_r ? '{vld: 1'b1, hash: hash} : '0;

  // -----------------------------------------------------------------------------------------
  // Configuration and table access
  // -----------------------------------------------------------------------------------------
  ita_fhash_ta u_ta (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_ta_req(i_ta_req),
      .o_ta_rsp(o_ta_rsp),
      .o_cfg   (cfg)
  );

  // The parse result carries more than the message uses.
  logic unused_res_bits;
  assign unused_res_bits = ^{i_lkp_res};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_vld |-> ##(FHASH_LATENCY) o_res.vld)
  else $error("ita_fhash: result not FHASH_LATENCY cycles after its frame");

  a_no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.vld |-> $past(
      i_lkp_vld, FHASH_LATENCY
  ))
  else $error("ita_fhash: result without a frame");

endmodule : ita_fhash
