// ita_ped_disp: dispatcher of the packet editor and dispatcher.
//
// Function: writes each word of a frame that is sent into its port's core-side egress FIFO
// (one word per cycle, broadcast data with a per-port write strobe), with the frame's trap
// header into the CPU port's header FIFO along with the first word, and a first word's trace
// flag and trace id beside it (the egress path keeps a traced frame's id until its transmit
// record). Words of discarded frames (disabled port) are not written; their drop event left at
// the read. Frames are counted at the transmit side (ita_ped_eport), not here.
// Latency: 1 cycle (registered write strobes).
// Handshakes: none: the read context took an egress FIFO credit for every word it read.
module ita_ped_disp
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NP = all_ports(CFG)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Word from the editor stage
    input  ped_word_t                    i_w,
    input  logic        [CFG.CORE_W-1:0] i_data,
    // Egress FIFO writes
    output logic        [        NP-1:0] o_wvalid,
    output ped_eg_ctl_t                  o_wctl,
    output logic        [CFG.CORE_W-1:0] o_wdata,
    // Trap header with the first word of a CPU-port frame
    output logic                         o_hdr_vld,
    output logic        [TRAP_HDR_W-1:0] o_hdr,
    // Trace flag and id of the frame, with its first word
    output logic                         o_wtrc,
    output trace_id_t                    o_wtid
);

  localparam port_t CPU = port_t'(cpu_port(CFG));

  logic                         send;  // the word is sent
  logic        [        NP-1:0] wvalid_r;
  ped_eg_ctl_t                  wctl_r;
  logic        [CFG.CORE_W-1:0] wdata_r;
  logic                         hdr_vld_r;
  logic        [TRAP_HDR_W-1:0] hdr_r;
  logic                         wtrc_r;
  trace_id_t                    wtid_r;

  assign send = i_w.vld && !i_w.discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r  <= '0;
      hdr_vld_r <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        wvalid_r[p] <= send && (i_w.port == port_t'(p));
      end
      hdr_vld_r <= send && i_w.sop && (i_w.port == CPU);
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      wctl_r.sop    <= i_w.sop;
      wctl_r.eop    <= i_w.eop;
      wctl_r.bad    <= i_w.bad;
      wctl_r.last_b <= i_w.last_b;
      wdata_r       <= i_data;
      wtrc_r        <= i_w.pkt.trace;
      wtid_r        <= i_w.pkt.trace_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send && i_w.sop && (i_w.port == CPU)) begin
      hdr_r <= trap_header(i_w.pkt);
    end
  end

  assign o_wvalid  = wvalid_r;
  assign o_wctl    = wctl_r;
  assign o_wdata   = wdata_r;
  assign o_hdr_vld = hdr_vld_r;
  assign o_hdr     = hdr_r;
  assign o_wtrc    = wtrc_r;
  assign o_wtid    = wtid_r;

  // Slot marks of the read path end at the editor.
  logic unused_w;
  assign unused_w = ^{i_w.bubble, i_w.bub_last, i_w.olen, i_w.pidx};

  a_wvalid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wvalid))
  else $error("ita_ped_disp: word written to more than one port");

  a_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w.vld |-> (int'(i_w.port) < NP))
  else $error("ita_ped_disp: word for a port out of range");

endmodule : ita_ped_disp
