// ita_prs_csum_csa: first step of the pipelined IPv4 header checksum.
//
// Function: takes the 16-bit lanes of the word that the network-header stage marked as inside
// an IPv4 header (record field csum.mask) and reduces them with a carry-save tree of full
// adders to two vectors (csum.ps, csum.pc) whose sum is the sum of the lanes. Works beside
// the stage that follows the network-header stage; the word and the mask pass that stage
// unchanged.
// Latency: combinational, no carry propagation. Handshakes: none.
module ita_prs_csum_csa
  import ita_cfg_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    // Pipeline record in and out
    input  prs_rec_t i_rec,
    output prs_rec_t o_rec
);

  localparam int unsigned NL = core_bytes(CFG) / 2;
  localparam int unsigned NLV = csa_levels(NL);

  logic [NL-1:0][CS_W-1:0] lanes;

  always_comb begin
    for (int q = 0; q < int'(NL); q++) begin
      lanes[q] = i_rec.csum.mask[q] ? CS_W'(i_rec.data[16*q+:16]) : '0;
    end
  end

  // A lane holds word bytes 2q and 2q + 1 swapped against network order; a one's complement
  // sum compared with all ones does not depend on the byte order.
  for (genvar l = 0; l < int'(NLV); l++) begin : g_lvl
    localparam int unsigned N = csa_cnt(NL, l);
    localparam int unsigned G = N / 3;
    /* verilator lint_off UNUSEDSIGNAL */
    // Entries past the values left at this level are zero and not read.
    logic [NL-1:0][CS_W-1:0] cur;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Of the last level only the two remaining vectors are read.
    logic [NL-1:0][CS_W-1:0] nv;
    /* verilator lint_on UNUSEDSIGNAL */
    if (l == 0) begin : g_first
      assign cur = lanes;
    end else begin : g_next
      assign cur = g_lvl[l-1].nv;
    end
    always_comb begin
      nv = '0;
      for (int g = 0; g < int'(G); g++) begin
        nv[2*g] = cur[3*g] ^ cur[3*g+1] ^ cur[3*g+2];
        nv[2*g+1] = ((cur[3*g] & cur[3*g+1]) | (cur[3*g] & cur[3*g+2]) |
                     (cur[3*g+1] & cur[3*g+2])) << 1;
      end
      for (int i = 3 * int'(G); i < int'(N); i++) begin
        nv[2*int'(G)+i-3*int'(G)] = cur[i];
      end
    end
  end

  always_comb begin
    o_rec = i_rec;
    o_rec.csum.ps = g_lvl[NLV-1].nv[0];
    o_rec.csum.pc = g_lvl[NLV-1].nv[1];
  end

  if (NLV < 1) begin : g_param_error
    $error("ita_prs_csum_csa: core word too narrow");
  end

endmodule : ita_prs_csum_csa
