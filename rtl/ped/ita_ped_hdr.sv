// ita_ped_hdr: rebuilt part of an edited frame's header (combinational).
//
// Function: forms output bytes 0 to HDR_OUT_B - 1 of an edited frame from its edit plan, the
// header snapshot (input bytes 0 to 31) and the router MAC: DA', SA', the output tag list,
// the EtherType after the tags and the pushed or swapped labels, laid out as the chapter
// "Packet editor and dispatcher", "Editor" defines. Bytes at and above the plan's p_out are
// not part of the rebuilt part; the editor takes the shifted tail there.
// Latency: none (combinational); the editor registers the output.
// Handshakes: none.
module ita_ped_hdr
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
(
    // Edit plan of the frame
    input  ped_plan_t                    i_plan,
    // Input bytes 0 to HDR_SNAP_B - 1, byte i in bits 8i+7:8i
    input  logic      [8*HDR_SNAP_B-1:0] i_snap,
    // Router MAC (source MAC of a routed frame when the next hop asks for it)
    input  mac_t                         i_router_mac,
    // Output bytes 0 to HDR_OUT_B - 1, byte i in bits 8i+7:8i
    output logic      [ 8*HDR_OUT_B-1:0] o_hdr
);

  localparam logic [15:0] TPID_C = 16'h8100;
  localparam logic [15:0] TPID_S = 16'h88A8;
  localparam logic [15:0] ET_MPLS = 16'h8847;
  localparam logic [15:0] ET_IPV4 = 16'h0800;
  localparam logic [15:0] ET_IPV6 = 16'h86DD;
  localparam int unsigned BLK_B = 10;  // EtherType and up to two labels
  localparam int unsigned TAG_MAX = 4;

  // Byte i of the snapshot and big-endian fields from it.
  function automatic logic [7:0] sb(logic [8*HDR_SNAP_B-1:0] s, int unsigned i);
    return s[8*i+:8];
  endfunction

  function automatic logic [31:0] s32(logic [8*HDR_SNAP_B-1:0] s, int unsigned i);
    return {s[8*i+:8], s[8*(i+1)+:8], s[8*(i+2)+:8], s[8*(i+3)+:8]};
  endfunction

  function automatic logic [7:0] dec8(logic [7:0] x);
    return (x == 8'd0) ? 8'd0 : x - 8'd1;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Fields from the snapshot (their offsets depend on the input tag count only: 0 to 2)
  // -----------------------------------------------------------------------------------------
  mac_t        da;
  mac_t        sa;
  logic [31:0] t0;
  logic [31:0] t1;
  logic [15:0] et_in;
  logic [31:0] top;  // top label stack entry
  logic [ 7:0] ip_ttl;

  always_comb begin
    for (int unsigned i = 0; i < 6; i++) begin
      da[8*(5-i)+:8] = sb(i_snap, i);
      sa[8*(5-i)+:8] = sb(i_snap, 6 + i);
    end
    t0 = s32(i_snap, 12);
    t1 = s32(i_snap, 16);
    case (i_plan.nt_in)
      2'd0:    et_in = {sb(i_snap, 12), sb(i_snap, 13)};
      2'd1:    et_in = {sb(i_snap, 16), sb(i_snap, 17)};
      default: et_in = {sb(i_snap, 20), sb(i_snap, 21)};
    endcase
    case (i_plan.nt_in)
      2'd0:    top = s32(i_snap, 14);
      2'd1:    top = s32(i_snap, 18);
      default: top = s32(i_snap, 22);
    endcase
    // IPv4 TTL (l3 + 8) or IPv6 hop limit (l3 + 7) of a frame without labels: l3 = 14 + 4 tags
    case ({
      i_plan.ip_v4, i_plan.nt_in
    })
      3'b1_00: ip_ttl = sb(i_snap, 22);
      3'b1_01: ip_ttl = sb(i_snap, 26);
      3'b1_10: ip_ttl = sb(i_snap, 30);
      3'b0_00: ip_ttl = sb(i_snap, 21);
      3'b0_01: ip_ttl = sb(i_snap, 25);
      default: ip_ttl = sb(i_snap, 29);
    endcase
  end

  // -----------------------------------------------------------------------------------------
  // MAC addresses, tags
  // -----------------------------------------------------------------------------------------
  mac_t                     da_out;
  mac_t                     sa_out;
  logic [TAG_MAX-1:0][31:0] tags;
  logic [       31:0]       t0_out;
  logic [       31:0]       t1_out;
  logic [       31:0]       n0;
  logic [       31:0]       n1;

  always_comb begin
    if (i_plan.routed) begin
      da_out = i_plan.mac.dmac;
      sa_out = i_plan.mac.smac_router ? i_router_mac : i_plan.mac.smac;
    end else begin
      da_out = da;
      sa_out = sa;
    end
    t0_out = i_plan.t0_rw ? {t0[31:12], i_plan.vid0} : t0;
    t1_out = i_plan.t1_rw ? {t1[31:12], i_plan.vid1} : t1;
    n0     = {(i_plan.nt_out >= 3'd2) ? TPID_S : TPID_C, i_plan.pcp, 1'b0, i_plan.vid0};
    n1     = {TPID_C, i_plan.pcp, 1'b0, i_plan.vid1};
    for (int unsigned u = 0; u < TAG_MAX; u++) begin
      case (i_plan.tsrc[u])
        TSRC_N0: tags[u] = n0;
        TSRC_N1: tags[u] = n1;
        TSRC_T0: tags[u] = t0_out;
        default: tags[u] = t1_out;
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------
  // EtherType and labels
  // -----------------------------------------------------------------------------------------
  logic [       15:0] et_out;
  logic [        2:0] tc_p;
  logic [        7:0] ttl_p;
  logic [       31:0] lbl_a;
  logic [       31:0] lbl_b;
  logic               s_a;
  logic               s_b;
  logic [8*BLK_B-1:0] blk;  // byte 0 (EtherType high byte) in bits 7:0

  always_comb begin
    case (i_plan.et_sel)
      ETS_MPLS: et_out = ET_MPLS;
      ETS_IPV4: et_out = ET_IPV4;
      ETS_IPV6: et_out = ET_IPV6;
      default:  et_out = et_in;
    endcase
    // Pushed labels: TC and TTL set by the next hop, or copied (top label, else IP TTL).
    if (i_plan.lbl.tc_set) begin
      tc_p = i_plan.lbl.tc;
    end else begin
      tc_p = i_plan.has_m ? top[11:9] : 3'd0;
    end
    if (i_plan.lbl.ttl_set) begin
      ttl_p = i_plan.lbl.ttl;
    end else if (i_plan.has_m) begin
      ttl_p = dec8(top[7:0]);
    end else if (i_plan.ip) begin
      ttl_p = dec8(ip_ttl);
    end else begin
      ttl_p = 8'hFF;
    end
    // Bottom of stack on the innermost pushed label of an unlabelled frame.
    s_a = !i_plan.has_m && (i_plan.n_lbl == 2'd1);
    s_b = !i_plan.has_m;
    if (i_plan.lbl_swap) begin
      lbl_a = {
        i_plan.lbl.label0, i_plan.lbl.tc_set ? i_plan.lbl.tc : top[11:9], top[8], dec8(top[7:0])
      };
    end else begin
      lbl_a = {i_plan.lbl.label0, tc_p, s_a, ttl_p};
    end
    lbl_b = {i_plan.lbl.label1, tc_p, s_b, ttl_p};
    blk = '0;
    blk[7:0] = et_out[15:8];
    blk[15:8] = et_out[7:0];
    for (int unsigned i = 0; i < 4; i++) begin
      blk[8*(2+i)+:8] = lbl_a[8*(3-i)+:8];
      blk[8*(6+i)+:8] = lbl_b[8*(3-i)+:8];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Layout: DA' SA' | tags | block at 12 + 4 nt_out (5 positions)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    o_hdr = '0;
    for (int unsigned i = 0; i < 6; i++) begin
      o_hdr[8*i+:8]     = da_out[8*(5-i)+:8];
      o_hdr[8*(6+i)+:8] = sa_out[8*(5-i)+:8];
    end
    for (int unsigned u = 0; u < TAG_MAX; u++) begin
      for (int unsigned i = 0; i < TAG_B; i++) begin
        o_hdr[8*(ETH_MAC_B+TAG_B*u+i)+:8] = tags[u][8*(3-i)+:8];
      end
    end
    for (int unsigned n = 0; n <= TAG_MAX; n++) begin
      if (i_plan.nt_out == 3'(n)) begin
        for (int unsigned i = 0; i < BLK_B; i++) begin
          if (ETH_MAC_B + TAG_B * n + i < HDR_OUT_B) begin
            o_hdr[8*(ETH_MAC_B+TAG_B*n+i)+:8] = blk[8*i+:8];
          end
        end
      end
    end
  end

  // The plan's geometry and IP fields are the editor's; the label entry's label is replaced.
  logic unused_plan;
  assign unused_plan = ^{i_plan, top[31:12]};

  if (ETH_MAC_B + TAG_B * TAG_MAX + BLK_B > HDR_OUT_B) begin : g_size_error
    $error("ita_ped_hdr: rebuilt part larger than HDR_OUT_B");
  end

endmodule : ita_ped_hdr
