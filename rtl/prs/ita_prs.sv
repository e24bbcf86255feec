// ita_prs: header parser of Itasca-ESW.
//
// Function: a chain of protocol stages (Ethernet, VLAN, VLAN, MPLS, MPLS, IPv4 or IPv6,
// extension header, extension header, TCP or UDP) that share one record type, each with a
// bypass, with an optional register after each stage (CFG.PRS_REG_MASK bit i after stage i;
// the result register after the last stage is always present). Each word passes every stage
// in the same number of cycles, so the latency is fixed whatever headers are present. Up to
// two packets per word (tail of one, head of the next); when both need the same stage in one
// word, the head packet goes through that stage again in the next cycle and the stages above
// it wait. Outputs: the words, unchanged and in order, one cycle after they are taken; one
// parse result per packet, in packet order, at most one per cycle.
// Latency: result pipe_regs(mask) cycles after the word holding the last header byte read
// (full stack on Edge-switch: ita_prs_pkg::full_stack_latency, 10 cycles at most).
// Handshakes: valid/ready on both word interfaces (o_rdy low during a collision's first pass,
// when the word interface to BM is full, for a starting frame without a result credit, or
// while a result waits on i_res_hold); a result credit is taken when a frame's first word is
// taken and i_res_credit returns one; no result leaves in a cycle with i_res_hold high.
module ita_prs
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Core bus from ING
    input  logic                           i_vld,
    output logic                           o_rdy,
    input  logic          [CFG.CORE_W-1:0] i_data,
    input  core_ctl_t                      i_ctl,
    // Core bus to BM (the words unchanged, in order)
    output logic                           o_vld,
    input  logic                           i_rdy,
    output logic          [CFG.CORE_W-1:0] o_data,
    output core_ctl_t                      o_ctl,
    // Parse results to RSV; a credit returns when BM frees a descriptor slot
    output logic                           o_res_vld,
    output parse_result_t                  o_res,
    input  logic                           i_res_credit,
    // The lookup path asks for one cycle without a new parse result so that a table access
    // waiting too long gets its RAM slot
    input  logic                           i_res_hold,
    // Interrupt event: a frame marked malformed (pulse with its result)
    output logic                           o_irq_malformed
);

  localparam logic [31:0] MASK = CFG.PRS_REG_MASK;
  localparam int unsigned CTL_W = $bits(core_ctl_t);
  localparam int unsigned CRW = $clog2(DESC_CREDITS + 1);

  // Records at the input and output of each stage; rec_so includes the checksum steps that
  // work beside the stages after the network header.
  prs_rec_t rec_si[NSTG]  /*verilator split_var*/;
  prs_rec_t rec_st[NSTG]  /*verilator split_var*/;
  prs_rec_t rec_so[NSTG]  /*verilator split_var*/;

  stg_vec_t coll;  // same-type collision at a stage
  stg_vec_t seg_coll;  // a collision in the stage's segment
  stg_vec_t dn_coll;  // a collision in a later segment: the stage's segment waits
  stg_vec_t seg_go;  // the stage's segment commits this cycle
  logic res_stall;  // a result waits for i_res_hold to drop: every segment waits
  logic any_coll;
  logic accept_ok;
  logic accept;
  logic skid_rdy;
  logic credit_avail;
  logic [CRW-1:0] credit_cnt;
  logic [CRW:0] inflight_r;  // assertion: frames taken whose result is not out yet

  // -----------------------------------------------------------------------------------------
  // Collision control. A collision in segment s: s takes the tail packet now (its output
  // register gets the word without the head packet), its input register keeps the word
  // without the tail packet for the second pass, and every register above waits. The input
  // word is not taken (o_rdy low) while any segment has a collision: segment 0 reads the
  // input word again in its second pass.
  // -----------------------------------------------------------------------------------------
  for (genvar k = 0; k < int'(NSTG); k++) begin : g_seg
    assign seg_coll[k] = |(coll & seg_same(MASK, k));
    assign dn_coll[k]  = |(coll & seg_after(MASK, k));
    if (seg_of(MASK, k) == 0) begin : g_first
      assign seg_go[k] = i_vld & ~res_stall & ~dn_coll[k] & (accept_ok | seg_coll[k]);
    end else begin : g_later
      assign seg_go[k] = ~res_stall & ~dn_coll[k];
    end
  end

  assign any_coll  = |coll;
  assign accept_ok = skid_rdy & (~i_ctl.sop | credit_avail);
  assign o_rdy     = accept_ok & ~any_coll & ~res_stall;
  assign accept    = i_vld & o_rdy;

  // -----------------------------------------------------------------------------------------
  // Stages
  // -----------------------------------------------------------------------------------------
  ita_prs_in #(
      .CFG(CFG)
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (i_vld),
      .i_data (i_data),
      .i_ctl  (i_ctl),
      .i_adv  (seg_go[STG_ETH]),
      .i_hmask(seg_coll[STG_ETH]),
      .o_rec  (rec_si[STG_ETH])
  );

  ita_prs_eth #(
      .CFG(CFG)
  ) u_eth (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_ETH]),
      .o_rec  (rec_st[STG_ETH]),
      .i_adv  (seg_go[STG_ETH]),
      .o_coll (coll[STG_ETH])
  );

  ita_prs_vlan #(
      .CFG(CFG),
      .IDX(0)
  ) u_vlan0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_VLAN0]),
      .o_rec  (rec_st[STG_VLAN0]),
      .i_adv  (seg_go[STG_VLAN0]),
      .o_coll (coll[STG_VLAN0])
  );

  ita_prs_vlan #(
      .CFG(CFG),
      .IDX(1)
  ) u_vlan1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_VLAN1]),
      .o_rec  (rec_st[STG_VLAN1]),
      .i_adv  (seg_go[STG_VLAN1]),
      .o_coll (coll[STG_VLAN1])
  );

  ita_prs_mpls #(
      .CFG(CFG),
      .IDX(0)
  ) u_mpls0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_MPLS0]),
      .o_rec  (rec_st[STG_MPLS0]),
      .i_adv  (seg_go[STG_MPLS0]),
      .o_coll (coll[STG_MPLS0])
  );

  ita_prs_mpls #(
      .CFG(CFG),
      .IDX(1)
  ) u_mpls1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_MPLS1]),
      .o_rec  (rec_st[STG_MPLS1]),
      .i_adv  (seg_go[STG_MPLS1]),
      .o_coll (coll[STG_MPLS1])
  );

  ita_prs_l3 #(
      .CFG(CFG)
  ) u_l3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_L3]),
      .o_rec  (rec_st[STG_L3]),
      .i_adv  (seg_go[STG_L3]),
      .o_coll (coll[STG_L3])
  );

  ita_prs_ext #(
      .CFG(CFG),
      .IDX(0)
  ) u_ext0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_EXT0]),
      .o_rec  (rec_st[STG_EXT0]),
      .i_adv  (seg_go[STG_EXT0]),
      .o_coll (coll[STG_EXT0])
  );

  ita_prs_ext #(
      .CFG(CFG),
      .IDX(1)
  ) u_ext1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_EXT1]),
      .o_rec  (rec_st[STG_EXT1]),
      .i_adv  (seg_go[STG_EXT1]),
      .o_coll (coll[STG_EXT1])
  );

  ita_prs_l4 #(
      .CFG(CFG)
  ) u_l4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rec  (rec_si[STG_L4]),
      .o_rec  (rec_st[STG_L4]),
      .i_adv  (seg_go[STG_L4]),
      .o_coll (coll[STG_L4])
  );

  // IPv4 header checksum: lane sum beside the first extension stage, running sum beside the
  // second, fold and compare in the result step.
  ita_prs_csum_csa #(
      .CFG(CFG)
  ) u_csum_csa (
      .i_rec(rec_st[STG_EXT0]),
      .o_rec(rec_so[STG_EXT0])
  );

  ita_prs_csum_acc #(
      .CFG(CFG)
  ) u_csum_acc (
      .i_clk  (i_clk),
      .i_rec  (rec_st[STG_EXT1]),
      .o_rec  (rec_so[STG_EXT1]),
      .i_adv  (seg_go[STG_EXT1]),
      .i_hmask(seg_coll[STG_EXT1])
  );

  for (genvar k = 0; k < int'(NSTG); k++) begin : g_so
    if ((k != int'(STG_EXT0)) && (k != int'(STG_EXT1))) begin : g_pass
      assign rec_so[k] = rec_st[k];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage boundaries: a register where the mask bit is set, else a wire
  // -----------------------------------------------------------------------------------------
  for (genvar b = 0; b < int'(NSTG) - 1; b++) begin : g_bnd
    if (MASK[b]) begin : g_reg
      prs_rec_t ld;
      // The upstream segment's output, without its head packet on its own collision, and
      // (segment 0) only for a word that is taken or in its first pass.
      always_comb begin
        ld       = rec_so[b];
        ld.vld   = rec_so[b].vld & seg_go[b];
        ld.h.act = rec_so[b].h.act & ~seg_coll[b];
      end
      ita_prs_breg #(
          .CFG(CFG)
      ) u_reg (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_rec  (ld),
          .i_load (~res_stall & ~dn_coll[b+1] & ~seg_coll[b+1]),
          .i_split(~res_stall & ~dn_coll[b+1] & seg_coll[b+1]),
          .o_rec  (rec_si[b+1])
      );
    end else begin : g_wire
      assign rec_si[b+1] = rec_so[b];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Results
  // -----------------------------------------------------------------------------------------
  ita_prs_res #(
      .CFG(CFG)
  ) u_res (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec          (rec_so[STG_L4]),
      .i_adv          (seg_go[STG_L4]),
      .i_hmask        (seg_coll[STG_L4]),
      .i_hold         (i_res_hold),
      .o_stall        (res_stall),
      .o_res_vld      (o_res_vld),
      .o_res          (o_res),
      .o_irq_malformed(o_irq_malformed)
  );

  ita_credit_cnt #(
      .MAX(DESC_CREDITS)
  ) u_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (accept & i_ctl.sop),
      .i_give (i_res_credit),
      .o_avail(credit_avail),
      .o_count(credit_cnt)
  );

  // -----------------------------------------------------------------------------------------
  // Words to BM: a registered slice; the parse pipeline reads the word beside it
  // -----------------------------------------------------------------------------------------
  ita_skid_buf #(
      .W(CTL_W + CFG.CORE_W)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(skid_rdy),
      .i_data ({i_ctl, i_data}),
      .o_valid(o_vld),
      .i_ready(i_rdy),
      .o_data ({o_ctl, o_data})
  );

  // -----------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // -----------------------------------------------------------------------------------------
  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_prs: configuration out of range");
  end
  if (!mask_ok(MASK)) begin : g_mask_error
    $error("ita_prs: PRS_REG_MASK must have bit %0d set and no higher bit", NSTG - 1);
  end
  if ((CFG.CORE_W < 128) || (CFG.CORE_W > 8 * MAX_CORE_B)) begin : g_width_error
    $error("ita_prs: core width out of range");
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + (CRW + 1)'(accept & i_ctl.sop) - (CRW + 1)'(o_res_vld);
    end
  end

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld && !o_rdy |=> i_vld && $stable(
      i_data
  ) && $stable(
      i_ctl
  ))
  else $error("ita_prs: input word changed before it was taken");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld && !i_rdy |=> o_vld && $stable(
      o_data
  ) && $stable(
      o_ctl
  ))
  else $error("ita_prs: output word changed before it was taken");

  a_result_of_a_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_vld |-> (inflight_r != '0))
  else $error("ita_prs: result without a frame");

  a_credit_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(credit_cnt) + int'(inflight_r)) <= int'(DESC_CREDITS))
  else $error("ita_prs: credits and frames in flight exceed the descriptor slots");

  a_coll_two_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      any_coll |-> (seg_coll[STG_ETH] ? (rec_si[STG_ETH].t.act && rec_si[STG_ETH].h.act) : 1'b1))
  else $error("ita_prs: collision in a word without two packets");

endmodule : ita_prs
