// Invariant proof of the deliberate test bug m18 (dv/mutants/mutants.tsv). The fault changes
// one statement of ita_ped_rdctx: in the branch taken when a frame's final read is granted
// (done), the next-cell valid nxt_vld_r is kept instead of cleared. Both assign the same value
// exactly when nxt_vld_r is already low in every such cycle, and then the mutated copy is
// equivalent to the RTL as written. This checker runs the RTL as written (u_gold) from a reset
// in the first cycle on, its inputs following the rules the dispatcher gives them: a grant only
// with the request; a dequeue response only while the scheduler holds a descriptor credit
// (the context's PED_DESC_SLOTS slots, one back with each o_slot_free); a next-cell pointer
// only as the answer to an earlier granted read that asked for one (want_next), at any later
// cycle. o_ok is low in a cycle after the first where done and nxt_vld_r are both high, or
// where one of the walk's invariants below fails; the proof (m18.sby, k-induction) asserts
// o_ok. Without the pointer rule the property fails within a few cycles (a bounded run of
// this checker), so the rule is what makes it hold.
module ita_mut_m18_inv
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter bit EDGE = 1'b0  // the Edge-switch configuration, else Lab-min
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_dq_vld,
    input  qm_pkt_t                    i_dq_pkt,
    input  logic      [SIDE_IDX_W-1:0] i_dq_sidx,
    input  logic                       i_tx_enable,
    input  logic                       i_eg_avail,
    input  logic                       i_drop_room,
    input  logic                       i_gnt,
    input  logic                       i_nxt_arrive,
    input  cell_ptr_t                  i_nxt_ptr,
    input  logic                       i_plan_vld,
    input  logic      [           1:0] i_plan_bub,
    output logic                       o_ok
);
  localparam cfg_t CFG = EDGE ? CFG_EDGE : CFG_LAB;
  localparam int unsigned CRW = $clog2(PED_DESC_SLOTS + 2);
  localparam int unsigned OWW = 4;
  localparam int unsigned WPC = words_per_cell(CFG);

  // Outputs of the RTL as written
  logic                  g_slot_free;
  logic                  g_req;
  cell_ptr_t             g_ptr;
  logic        [    1:0] g_word;
  logic                  g_free;
  logic                  g_last;
  ped_rd_tag_t           g_tag;

  // The proof's only initial value: reset is forced in the first cycle, the check starts in
  // the second. Every other register starts from any value.
  logic                  started_r = 1'b0;
  logic                  rst_n;
  logic                  dq_vld;
  logic                  gnt;
  logic                  nxt_arrive;
  logic        [CRW-1:0] credit_r;  // descriptor credits held by the scheduler
  logic        [OWW-1:0] owed_r;  // granted reads asking for a next-cell pointer, unanswered

  assign rst_n      = i_rst_n && started_r;
  assign dq_vld     = i_dq_vld && (credit_r != '0);
  assign gnt        = i_gnt && g_req;
  assign nxt_arrive = i_nxt_arrive && (owed_r != '0);

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!rst_n) begin
      credit_r <= CRW'(PED_DESC_SLOTS);
      owed_r   <= '0;
    end else begin
      credit_r <= credit_r - CRW'(dq_vld) + CRW'(g_slot_free);
      owed_r   <= owed_r + OWW'(gnt && g_tag.want_next) - OWW'(nxt_arrive);
    end
  end

  ita_ped_rdctx #(
      .CFG(CFG)
  ) u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_dq_vld    (dq_vld),
      .i_dq_pkt    (i_dq_pkt),
      .i_dq_sidx   (i_dq_sidx),
      .o_slot_free (g_slot_free),
      .i_tx_enable (i_tx_enable),
      .i_eg_avail  (i_eg_avail),
      .i_drop_room (i_drop_room),
      .o_req       (g_req),
      .o_ptr       (g_ptr),
      .o_word      (g_word),
      .o_free      (g_free),
      .o_last      (g_last),
      .o_tag       (g_tag),
      .i_gnt       (gnt),
      .i_nxt_arrive(nxt_arrive),
      .i_nxt_ptr   (i_nxt_ptr),
      .i_plan_vld  (i_plan_vld),
      .i_plan_bub  (i_plan_bub)
  );


  // In every cycle in which the frame's final read is granted (done), the next-cell valid
  // is already low, so that the statement the fault changes assigns the same value either way.
  // Invariants of the walk that make the property inductive (k-induction proves them with
  // it): at most one next-cell pointer owed; the next pointer known only for a cell that is
  // not the last, never at a cell's first word, and not while one is owed; none owed for the
  // last cell, at a cell's first word with its pointer known, in the bubble tail or when idle;
  // the final-read and last-cell flags agree with their counters, the word is inside the
  // cell, and the reads left agree with the cells left and the word in the cell.
  logic inv_owed_one;
  logic inv_nxt;
  logic inv_owed;
  logic inv_flags;
  logic inv_counts;
  logic inv_ok;
  int unsigned reads_left;

  assign reads_left = 32'(u_gold.rem_r) + 32'(u_gold.word_r);
  assign inv_owed_one = (owed_r <= OWW'(1));
  assign inv_nxt = !(u_gold.nxt_vld_r && u_gold.last_cell_r) &&
      (!u_gold.nxt_vld_r || (u_gold.word_r != '0)) &&
      ((owed_r == '0) || !u_gold.nxt_vld_r);
  assign inv_owed = ((owed_r == '0) || !(u_gold.cur_vld_r && u_gold.last_cell_r)) &&
      ((owed_r == '0) || !u_gold.cur_vld_r || (u_gold.word_r != '0)) &&
      (!u_gold.tail_r || ((owed_r == '0) && !u_gold.nxt_vld_r)) &&
      (u_gold.act_r || ((owed_r == '0) && !u_gold.nxt_vld_r));
  assign inv_flags = !u_gold.act_r || u_gold.tail_r ||
      (!(u_gold.last_read_r && !u_gold.last_cell_r) &&
       (u_gold.last_cell_r == (u_gold.crem_r == '0)) &&
       (u_gold.last_read_r == (u_gold.rem_r == '0)));
  assign inv_counts = !u_gold.act_r || u_gold.tail_r ||
      ((32'(u_gold.word_r) < WPC) && (reads_left >= 32'(u_gold.crem_r) * WPC) &&
       (reads_left <= 32'(u_gold.crem_r) * WPC + WPC - 1));
  assign inv_ok = inv_owed_one && inv_nxt && inv_owed && inv_flags && inv_counts;

  // The property: in every cycle in which the frame's final read is granted (done), the
  // next-cell valid is already low.
  assign o_ok = !started_r || (inv_ok && !(u_gold.done && u_gold.nxt_vld_r));
endmodule
