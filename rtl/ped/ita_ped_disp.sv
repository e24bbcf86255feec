// ita_ped_disp: dispatcher of the packet editor and dispatcher.
//
// Function: writes each word of a frame that is sent into its port's core-side egress FIFO
// (one word per cycle, broadcast data with a per-port write strobe), with the frame's trap
// header into the CPU port's header FIFO along with the first word, and reports each sent
// frame with its last word on o_evt_tx (idx = port, bytes = bytes on the egress stream: the
// frame length, plus the 16-byte trap header on the CPU port). Words of discarded frames
// (disabled port) are not written; their drop event left at the read.
// Latency: 1 cycle (registered write strobes and event).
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
    // Transmitted frame event
    output cnt_evt_t                     o_evt_tx
);

  localparam port_t CPU = port_t'(cpu_port(CFG));

  logic                         send;  // the word is sent
  logic        [        NP-1:0] wvalid_r;
  ped_eg_ctl_t                  wctl_r;
  logic        [CFG.CORE_W-1:0] wdata_r;
  logic                         hdr_vld_r;
  logic        [TRAP_HDR_W-1:0] hdr_r;
  cnt_evt_t                     evt_r;
  cnt_evt_t                     evt_nxt;

  assign send = i_w.vld && !i_w.discard;

  always_comb begin
    evt_nxt       = '0;
    evt_nxt.vld   = send && i_w.eop;
    evt_nxt.idx   = 8'(i_w.port);
    evt_nxt.bytes = (i_w.port == CPU) ? (i_w.olen + len_t'(TRAP_HDR_B)) : i_w.olen;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r  <= '0;
      hdr_vld_r <= 1'b0;
      evt_r     <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        wvalid_r[p] <= send && (i_w.port == port_t'(p));
      end
      hdr_vld_r <= send && i_w.sop && (i_w.port == CPU);
      evt_r     <= evt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      wctl_r.sop    <= i_w.sop;
      wctl_r.eop    <= i_w.eop;
      wctl_r.bad    <= i_w.bad;
      wctl_r.last_b <= i_w.last_b;
      wdata_r       <= i_data;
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
  assign o_evt_tx  = evt_r;

  // Slot marks of the read path end at the editor.
  logic unused_w;
  assign unused_w = ^{i_w.bubble, i_w.bub_last};

  a_wvalid_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wvalid))
  else $error("ita_ped_disp: word written to more than one port");

  a_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w.vld |-> (int'(i_w.port) < NP))
  else $error("ita_ped_disp: word for a port out of range");

endmodule : ita_ped_disp
