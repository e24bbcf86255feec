// ita_bm_order: arrival order per source port between the join's unicast frames and the
// replicator's copies.
//
// Function: counts per source port the frames handed to the replicator whose last copy request
// the enqueue stage has not taken yet; o_pend[p] is high while the count of port p is not zero.
// The join holds a unicast frame of port p while o_pend[p] is high, so the frame enters the
// enqueue stage after every copy of each earlier frame of port p. A frame handed over after a
// unicast frame of its port comes after that frame was taken, so its copies follow it. The
// enqueue stage decides and enqueues in the order it takes requests: frames from one ingress
// port reach each queue in arrival order, unicast frames and copies alike.
// Hazards: the replicator holds at most its frame FIFO and two pipeline stages of frames
// (MCR_FRM_D + 2 = 6), so a count of PEND_W bits cannot wrap (asserted).
// Latency: o_pend is a register: high from the cycle after the hand-over, low from the cycle
// after the enqueue stage took the frame's last request.
// Handshakes: none; the inputs are events of the cycle (the join passes on one frame per cycle,
// the enqueue stage takes one request per cycle).
module ita_bm_order
  import ita_cfg_pkg::*;
  import ita_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // The join: a unicast frame taken by the enqueue stage, a frame handed to the replicator
    input  logic                  i_u_take,
    input  port_t                 i_u_port,
    input  logic                  i_handoff,
    input  port_t                 i_handoff_port,
    // The enqueue stage took a copy request of the replicator; last: the frame's last request
    input  logic                  i_m_take,
    input  logic                  i_m_last,
    input  port_t                 i_m_port,
    // A frame of the source port is in the replicator (index = source port)
    output logic  [2**PORT_W-1:0] o_pend
);

  localparam int unsigned NPA = all_ports(CFG);
  localparam int unsigned PEND_W = 4;
  localparam int unsigned PIW = $clog2(NPA);

  if (!cfg_check(CFG) || (NPA > 2 ** PORT_W)) begin : g_cfg_error
    $error("ita_bm_order: configuration not supported");
  end

  logic [PEND_W-1:0] cnt_r  [NPA];
  logic [PEND_W-1:0] cnt_nxt[NPA];
  logic [   NPA-1:0] pend_r;
  logic              done;
  // The ports as indices of the per-port arrays (every source port is below NPA, asserted).
  logic [   PIW-1:0] u_idx;
  logic [   PIW-1:0] h_idx;
  logic [   PIW-1:0] m_idx;

  assign done  = i_m_take && i_m_last;
  assign u_idx = i_u_port[PIW-1:0];
  assign h_idx = i_handoff_port[PIW-1:0];
  assign m_idx = i_m_port[PIW-1:0];

  always_comb begin
    for (int unsigned p = 0; p < NPA; p++) begin
      cnt_nxt[p] = cnt_r[p] + PEND_W'(i_handoff && (32'(i_handoff_port) == p)) -
          PEND_W'(done && (32'(i_m_port) == p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < NPA; p++) begin
        cnt_r[p] <= '0;
      end
      pend_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NPA; p++) begin
        cnt_r[p]  <= cnt_nxt[p];
        pend_r[p] <= (cnt_nxt[p] != '0);
      end
    end
  end

  assign o_pend = (2 ** PORT_W)'(pend_r);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_u_take && i_handoff))
  else $error("ita_bm_order: the join passed on two frames in one cycle");
  a_port_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_u_take -> (32'(i_u_port) < NPA)) && (i_handoff -> (32'(i_handoff_port) < NPA)) &&
      (i_m_take -> (32'(i_m_port) < NPA)))
  else $error("ita_bm_order: source port out of range");
  a_pend_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_handoff |-> (cnt_r[h_idx] != {PEND_W{1'b1}}))
  else $error("ita_bm_order: frames of port %0d in the replicator overflow", i_handoff_port);
  a_pend_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done |-> (cnt_r[m_idx] != '0) || (i_handoff && (i_handoff_port == i_m_port)))
  else $error("ita_bm_order: last copy request of port %0d with no frame handed over", i_m_port);
  a_uni_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_u_take |-> !o_pend[i_u_port])
  else $error("ita_bm_order: unicast frame of port %0d taken past the replicator", i_u_port);

  // Order shadow (simulation only), independent of the counts above: every frame the join
  // passes on gets the next sequence number of its source port; the frames handed to the
  // replicator wait in a shadow queue, the head being the frame whose copy requests the
  // enqueue stage takes. Checked: a unicast frame is taken with no earlier frame of its port
  // in the shadow queue, and the requests of each source port are taken with sequence
  // numbers that never go back (unicast frames and copies of one port in arrival order).
`ifndef SYNTHESIS
  localparam int unsigned SD = 16;
  localparam int unsigned SW = $clog2(SD);

  logic  [   15:0] seq_r      [NPA];
  logic  [   15:0] taken_r    [NPA];
  logic  [NPA-1:0] seen_r;
  port_t           sh_port_r  [ SD];
  logic  [   15:0] sh_seq_r   [ SD];
  logic  [ SW-1:0] sh_rd_r;
  logic  [ SW-1:0] sh_wr_r;
  logic  [   SW:0] sh_cnt_r;
  logic            sh_older_u;
  logic            sh_back;
  port_t           sh_hp;
  logic  [   15:0] sh_hs;

  logic  [PIW-1:0] hp_idx;

  assign sh_hp  = sh_port_r[sh_rd_r];
  assign hp_idx = sh_hp[PIW-1:0];
  assign sh_hs  = sh_seq_r[sh_rd_r];

  // An earlier frame of the unicast frame's port still in the shadow queue.
  always_comb begin
    sh_older_u = 1'b0;
    for (int unsigned i = 0; i < SD; i++) begin
      if ((32'(i) < 32'(sh_cnt_r)) && (sh_port_r[SW'(32'(sh_rd_r)+i)] == i_u_port)) begin
        sh_older_u = 1'b1;
      end
    end
  end

  // A copy request taken with a sequence number before that of the last request taken of its
  // port (a unicast frame is numbered when it is taken, so it cannot go back).
  always_comb begin
    sh_back = 1'b0;
    if (i_m_take && (sh_cnt_r != '0) && seen_r[hp_idx]) begin
      sh_back = $signed(sh_hs - taken_r[hp_idx]) < 0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < NPA; p++) begin
        seq_r[p]   <= '0;
        taken_r[p] <= '0;
      end
      seen_r   <= '0;
      sh_rd_r  <= '0;
      sh_wr_r  <= '0;
      sh_cnt_r <= '0;
    end else begin
      if (i_u_take) begin
        seq_r[u_idx]   <= seq_r[u_idx] + 1'b1;
        taken_r[u_idx] <= seq_r[u_idx];
        seen_r[u_idx]  <= 1'b1;
      end
      if (i_handoff) begin
        seq_r[h_idx]       <= seq_r[h_idx] + 1'b1;
        sh_port_r[sh_wr_r] <= i_handoff_port;
        sh_seq_r[sh_wr_r]  <= seq_r[h_idx];
        sh_wr_r            <= sh_wr_r + 1'b1;
      end
      if (i_m_take && (sh_cnt_r != '0)) begin
        taken_r[hp_idx] <= sh_hs;
        seen_r[hp_idx]  <= 1'b1;
        if (i_m_last) begin
          sh_rd_r <= sh_rd_r + 1'b1;
        end
      end
      sh_cnt_r <= sh_cnt_r + (SW + 1)'(i_handoff) -
          (SW + 1)'(i_m_take && i_m_last && (sh_cnt_r != '0));
    end
  end

  a_sh_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handoff |-> (32'(sh_cnt_r) < SD))
  else $error("ita_bm_order: order shadow full");
  a_sh_copy_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_take |-> (sh_cnt_r != '0) && (i_m_port == sh_hp))
  else
    $error("ita_bm_order: copy request of port %0d, frame of port %0d expected", i_m_port, sh_hp);
  a_uni_after_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_u_take |-> !sh_older_u)
  else
    $error(
        "ita_bm_order: unicast frame of port %0d enters the enqueue stage before the copies of %s",
        i_u_port,
        "an earlier frame of its port"
    );
  a_port_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sh_back)
  else $error("ita_bm_order: requests of one source port taken out of arrival order");
`endif

endmodule : ita_bm_order
