// ita_ped_side: side RAM of the dispatcher's descriptors.
//
// Function: the side fields of each dequeue response (ita_ped_pkg, ped_desc_t: a MAC port's
// VLAN operations, headers present and network header offset; the CPU port's trap header
// fields) are written at the port's next entry (o_widx[port], SIDE_IDX_W bits, the ports'
// entries in turn) as the response arrives; the read context keeps the entry with the
// descriptor. A frame's first read reads its entry (i_re, read tag stage 0), and the side
// fields join the frame's descriptor in the next cycle (o_pkt, read tag stage 1). A port's
// descriptors from the response to their first read are at most the read context's FIFO
// (PED_DESC_SLOTS, the scheduler's credits) and the frame it walks, fewer than the entries
// per port, so an entry is read before it is written again (asserted).
// Latency: read data in the cycle after i_re (ita_ram_1r1w); a response's entry may be read
// from the cycle after its write.
// Handshakes: none; one write and one read per cycle.
module ita_ped_side
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NP = all_ports(CFG)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Dequeue responses (write)
    input  deq_rsp_t                                   i_deq_rsp,
    // Entry of each port's next response
    output logic      [        NP-1:0][SIDE_IDX_W-1:0] o_widx,
    // First read of a frame (read tag stage 0): port and entry
    input  logic                                       i_re,
    input  port_t                                      i_rport,
    input  logic      [SIDE_IDX_W-1:0]                 i_ridx,
    // The frame's descriptor in read tag stage 1 (side fields zero) and its port
    input  ped_desc_t                                  i_pkt,
    input  port_t                                      i_pkt_port,
    // ... with its side fields joined
    output ped_desc_t                                  o_pkt
);

  localparam int unsigned PIW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned SAW = PIW + SIDE_IDX_W;
  localparam int unsigned SIDE_D = 1 << SAW;
  localparam port_t CPU = port_t'(cpu_port(CFG));

  logic [    NP-1:0][SIDE_IDX_W-1:0] widx_r;
  logic                              we;
  logic [   SAW-1:0]                 waddr;
  logic [   SAW-1:0]                 raddr;
  logic [SIDE_W-1:0]                 rdata;
  logic [   PIW-1:0]                 dq_pi;

  assign dq_pi  = i_deq_rsp.port[PIW-1:0];
  assign we     = i_deq_rsp.vld;
  assign waddr  = {dq_pi, widx_r[dq_pi]};
  assign raddr  = {i_rport[PIW-1:0], i_ridx};
  assign o_widx = widx_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (!i_rst_n) begin
        widx_r[p] <= '0;
      end else if (i_deq_rsp.vld && (i_deq_rsp.port == port_t'(p))) begin
        widx_r[p] <= widx_r[p] + 1'b1;
      end
    end
  end

  ita_ram_1r1w #(
      .W(SIDE_W),
      .D(SIDE_D)
  ) u_side_ram (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(side_pack(i_deq_rsp.pkt, i_deq_rsp.port == CPU))
  );

  assign o_pkt = side_join(i_pkt, rdata, i_pkt_port == CPU);

  // The queue, and the port bits above the index (ports are asserted in range by ita_ped).
  logic unused_port;
  assign unused_port = ^{i_deq_rsp.queue, i_rport};

  // -----------------------------------------------------------------------------------------
  // Assertions: entries in use, from the response's write to the frame's first read. The
  // flags exist in simulation only.
  // -----------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [SIDE_D-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      for (int unsigned e = 0; e < SIDE_D; e++) begin
        if (we && (waddr == SAW'(e))) begin
          live_r[e] <= 1'b1;
        end else if (i_re && (raddr == SAW'(e))) begin
          live_r[e] <= 1'b0;
        end
      end
    end
  end

  a_side_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we |-> !live_r[waddr])
  else $error("ita_ped_side: entry of port %0d written over a waiting descriptor", dq_pi);

  a_side_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> live_r[raddr])
  else $error("ita_ped_side: first read of port %0d without its side fields", i_rport);
`endif

endmodule : ita_ped_side
