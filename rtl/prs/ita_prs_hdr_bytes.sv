// ita_prs_hdr_bytes: the bytes of one header that a stage reads, gathered across words.
//
// Function: one ita_prs_getbyte per byte offset set in FMASK, each multiplexing only the word
// positions that byte can occupy for the header start offsets OFFS. A header with a single
// possible offset is located by the word offsets (i_w_*), any other by the header positions
// (i_r_*). The bytes are taken for the packet the stage serves in this word (i_ok_t or
// i_ok_h) and captured into a register on i_cap, so that a header spread over several words
// is complete in its last word: for the tail packet a byte whose position lies before this
// word comes from the capture register.
// Latency: combinational to the outputs; captures on the clock edge.
// Handshakes: none; i_cap is the commit of the stage's segment.
module ita_prs_hdr_bytes
  import ita_cfg_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t                  CFG   = CFG_EDGE,
    parameter off_set_t              OFFS  = off_set_t'(1),  // header start offsets
    parameter logic     [FB_MAX-1:0] FMASK = '0              // header bytes to extract
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Core word
    input  logic    [CFG.CORE_W-1:0] i_data,
    // Tail and head packet: header position, word offset, served in this word (exclusive)
    input  rpos_t                    i_r_t,
    input  rpos_t                    i_w_t,
    input  logic                     i_ok_t,
    input  rpos_t                    i_r_h,
    input  rpos_t                    i_w_h,
    input  logic                     i_ok_h,
    // Commit: capture the bytes found in this word
    input  logic                     i_cap,
    // Tail packet's bytes (captured earlier or in this word), the served packet's bytes, and
    // the capture registers alone (for decisions that must not depend on this word's bytes)
    output hbytes_t                  o_byte_t,
    output hbytes_t                  o_byte_w,
    output hbytes_t                  o_cap
);

  localparam bit FIXED = (off_count(OFFS) == 1);
  localparam int unsigned H0 = off_first(OFFS);

  rpos_t key_t;
  rpos_t key_h;

  assign key_t = FIXED ? i_w_t : i_r_t;
  assign key_h = FIXED ? i_w_h : i_r_h;

  for (genvar f = 0; f < int'(FB_MAX); f++) begin : g_b
    if (FMASK[f]) begin : g_on
      logic [7:0] bus;
      logic       here;
      logic [7:0] cap_r;
      logic       earlier;  // the tail packet's byte lies in an earlier word

      ita_prs_getbyte #(
          .CFG  (CFG),
          .POS  (pos_set(CFG, OFFS, f)),
          .FO   (f),
          .FIXED(FIXED),
          .H0   (H0)
      ) u_get (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_data (i_data),
          .i_key_t(key_t),
          .i_ok_t (i_ok_t),
          .i_key_h(key_h),
          .i_ok_h (i_ok_h),
          .o_byte (bus),
          .o_here (here)
      );

      // Datapath capture: read only for a tail packet whose byte lay in an earlier word.
      always_ff @(posedge i_clk) begin
        if (i_cap && here) begin
          cap_r <= bus;
        end
      end

      if (FIXED) begin : g_fixed
        assign earlier = (i_w_t > rpos_t'(int'(H0) + f));
      end else begin : g_rel
        assign earlier = (i_r_t < rpos_t'(-f));
      end

      assign o_byte_t[f] = earlier ? cap_r : bus;
      assign o_byte_w[f] = bus;
      assign o_cap[f] = cap_r;
    end else begin : g_off
      assign o_byte_t[f] = '0;
      assign o_byte_w[f] = '0;
      assign o_cap[f] = '0;
    end
  end

  if (off_count(OFFS) == 0) begin : g_param_error
    $error("ita_prs_hdr_bytes: empty set of header offsets");
  end

endmodule : ita_prs_hdr_bytes
