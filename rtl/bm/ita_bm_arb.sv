// ita_bm_arb: grants the two one-port buffer banks each cycle to the cell reads, the cell
// write and a table access.
//
// Function: one access per bank per cycle. In order of priority:
//   1. the queued read (a read held back last cycle) on its bank: it must go now to keep the
//      fixed read latency;
//   2. a table access that waited BM_TA_WAIT cycles, on its bank;
//   3. the new read on its bank, unless a write held back last cycle needs exactly that
//      bank: then the write goes and the read enters the one-entry queue;
//   4. the write (always of a whole new cell): a bank with a free cell that no read uses,
//      the bank with more free cells when both qualify;
//   5. a table access in a bank left idle.
// A write that does not go is held; it wins the next cycle over a new read (not over the
// queued read). A write is held only when every bank with a free cell is taken: both banks
// by the queued and the new read (or a claiming table access), or the one bank that still has
// a free cell by a read. While a read of that bank comes every cycle the queue stays occupied
// and the bank is never free: a claiming table access and a long-held write get it through
// the read hold (ita_bm_hold), which empties the queue for one cycle.
// Latency: combinational; one flop (the write was held).
module ita_bm_arb (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Queued read (from the previous cycle), must go
    input  logic       i_q_vld,
    input  logic       i_q_bank,
    // New read request
    input  logic       i_n_vld,
    input  logic       i_n_bank,
    // Cell write (a whole new cell: any bank with a free head)
    input  logic       i_w_req,
    input  logic [1:0] i_fl_head_vld,  // free head available per bank
    input  logic       i_pref_bank,    // bank with more free cells
    // Table access to a cell
    input  logic       i_t_req,
    input  logic       i_t_bank,
    input  logic       i_t_urgent,
    // Grants
    output logic       o_n_go,         // new read goes now (else it is queued)
    output logic       o_w_go,
    output logic       o_w_bank,
    output logic       o_t_go
);

  logic       w_hold_r;
  logic [1:0] w_ok;
  logic [1:0] busy_q;
  logic       t_pri;
  logic [1:0] busy1;
  logic       n_can;
  logic [1:0] n_mask;
  logic [1:0] cand_free;
  logic [1:0] cand_pri;
  logic [1:0] busy2;

  // Banks the write may use: those with a free cell.
  assign w_ok = i_w_req ? i_fl_head_vld : 2'b00;

  assign busy_q = i_q_vld ? (2'b01 << i_q_bank) : 2'b00;
  assign t_pri = i_t_req && i_t_urgent && !busy_q[i_t_bank];
  assign busy1 = busy_q | (t_pri ? (2'b01 << i_t_bank) : 2'b00);
  assign n_can = i_n_vld && !busy1[i_n_bank];
  assign n_mask = n_can ? (2'b01 << i_n_bank) : 2'b00;

  assign cand_free = w_ok & ~busy1 & ~n_mask;
  assign cand_pri = w_ok & ~busy1;

  always_comb begin
    o_w_go   = 1'b0;
    o_w_bank = i_pref_bank;
    if (cand_free != 2'b00) begin
      o_w_go   = 1'b1;
      o_w_bank = cand_free[i_pref_bank] ? i_pref_bank : !i_pref_bank;
    end else if (w_hold_r && (cand_pri != 2'b00)) begin
      o_w_go   = 1'b1;
      o_w_bank = cand_pri[i_pref_bank] ? i_pref_bank : !i_pref_bank;
    end
  end

  assign o_n_go = n_can && !(o_w_go && (o_w_bank == i_n_bank));
  assign busy2  = busy1 | (o_n_go ? (2'b01 << i_n_bank) : 2'b00) |
      (o_w_go ? (2'b01 << o_w_bank) : 2'b00);
  assign o_t_go = t_pri || (i_t_req && !busy2[i_t_bank]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_hold_r <= 1'b0;
    end else begin
      w_hold_r <= i_w_req && !o_w_go;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // At most one access per bank.
  a_one_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_w_go && i_q_vld && (o_w_bank == i_q_bank)) &&
      !(o_w_go && o_n_go && (o_w_bank == i_n_bank)) &&
      !(o_t_go && o_w_go && (i_t_bank == o_w_bank)) &&
      !(o_t_go && o_n_go && (i_t_bank == i_n_bank)) &&
      !(o_t_go && i_q_vld && (i_t_bank == i_q_bank)) &&
      !(o_n_go && i_q_vld && (i_n_bank == i_q_bank)))
  else $error("ita_bm_arb: two accesses granted on one bank");
  a_w_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_go |-> w_ok[o_w_bank])
  else $error("ita_bm_arb: write granted on a bank it may not use");
  // The bank rule: a write takes the bank of a new read only when it was held back in the
  // previous cycle and no other bank with a free cell is left to it.
  a_bank_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_go && i_n_vld && (o_w_bank == i_n_bank) |->
      w_hold_r && !(w_ok[!o_w_bank] && !busy1[!o_w_bank]))
  else $error("ita_bm_arb: write took the bank of a new read");
  // A write is held back only when every bank with a free cell is taken by a read or a
  // claiming table access.
  a_w_held_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_req && !o_w_go |-> ((w_ok & ~busy1 & ~n_mask) == 2'b00))
  else $error("ita_bm_arb: write held back with a bank free");
  // A new read is held back only behind the queued read or a prior client; the queue then
  // holds it for one cycle (its slot frees as the queued read goes this cycle).
  a_n_queued_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_n_vld && !o_n_go |=> i_q_vld)
  else $error("ita_bm_arb: held read was not queued");

endmodule : ita_bm_arb
