// ita_async_fifo_fv: formal wrapper of the dual-clock gray-pointer FIFO ita_async_fifo.
//
// Function: instantiates ita_async_fifo with one reset for both sides and free clocks, data,
// valids, readies, commits and rewinds (the proof runs in SymbiYosys' multiclock mode: each
// clock is a free input, so every order and ratio of the two clocks' edges is covered). The
// wrapper gives the FIFO only legal inputs: nothing before each side has seen three edges of
// its clock out of reset, no write while o_wfull, no commit with a rewind. It counts the
// committed writes (write clock), the speculative ones since the last commit and the reads
// (read clock); the solver marks any one write (i_mark), whose data and position in the
// committed order are kept. Properties (immediate assertions over registers only, checked
// at every step; the same properties run as concurrent SVA in the Verilator bench
// dv/tb/common_fv, with ita_fv_sva_async_fifo):
//   p_occ     entries held (committed writes minus reads) never exceed 2**AW + 1 (RAM and
//             output register): no write overwrites an unread entry, no read of an empty one
//   p_valid   o_rvalid only while an entry is held (empty)
//   p_wfree   o_wfree never shows more room than the RAM has (full, conservative)
//   p_rlevel  o_rlevel never shows more entries than are committed (empty, conservative)
//   p_data    the marked entry, when it is the oldest held, is offered with its data
//             (ordering: any position of the committed order leaves with its data); with
//             ORDER only
// Reset: the proof starts in reset, which lasts at least two edges of each clock and never
// comes again (a reset in traffic is run by the Verilator bench only).
module ita_async_fifo_fv #(
    parameter int unsigned W     = 2,
    parameter int unsigned AW    = 2,
    parameter bit          PKT   = 1'b0,
    // 1: p_data is checked too (the proof script checks it in a bounded task of its own)
    parameter bit          ORDER = 1'b1
) (
    input logic         i_wclk,
    input logic         i_rclk,
    input logic         i_rst_n,
    input logic         i_wvalid,
    input logic [W-1:0] i_wdata,
    input logic         i_wcommit,
    input logic         i_wrewind,
    input logic         i_rready,
    input logic         i_mark
);

  localparam int unsigned DEPTH = 1 << AW;
  localparam int unsigned CW = AW + 2;  // position counters, modulo 2**CW (above 2**AW + 2)

  // Edges of each clock seen out of reset (three: the cell's reset synchronizers have let
  // the side go).
`ifdef FORMAL
  logic [1:0] w_up_r = '0;
  logic [1:0] r_up_r = '0;
  logic [1:0] w_dn_r = '0;
  logic [1:0] r_dn_r = '0;
  logic       w_seen_r = 1'b0;
  logic       r_seen_r = 1'b0;

  always_ff @(posedge i_wclk) begin
    if (!i_rst_n && w_dn_r != 2'd2) w_dn_r <= w_dn_r + 2'd1;
    if (i_rst_n) w_seen_r <= 1'b1;
  end

  always_ff @(posedge i_rclk) begin
    if (!i_rst_n && r_dn_r != 2'd2) r_dn_r <= r_dn_r + 2'd1;
    if (i_rst_n) r_seen_r <= 1'b1;
  end

  // One reset at the start, at least two edges of each clock long, never again.
  always_comb begin
    a_reset_once : assume (!(w_seen_r || r_seen_r) || i_rst_n);
    a_reset_long : assume (!i_rst_n || ((w_dn_r == 2'd2) && (r_dn_r == 2'd2)));
  end
`else
  logic [1:0] w_up_r;
  logic [1:0] r_up_r;
`endif

  logic w_live;
  logic r_live;

  always_ff @(posedge i_wclk) begin
    if (!i_rst_n) w_up_r <= '0;
    else if (w_up_r != 2'd3) w_up_r <= w_up_r + 2'd1;
  end

  always_ff @(posedge i_rclk) begin
    if (!i_rst_n) r_up_r <= '0;
    else if (r_up_r != 2'd3) r_up_r <= r_up_r + 2'd1;
  end

  assign w_live = (w_up_r == 2'd3);
  assign r_live = (r_up_r == 2'd3);

  logic         wfull;
  logic [ AW:0] wfree;
  logic         rvalid;
  logic [W-1:0] rdata;
  logic [ AW:0] rlevel;
  logic         wr;
  logic         commit;
  logic         rewind;
  logic         rd;

  assign wr     = i_wvalid && !wfull && w_live;
  assign rewind = PKT && i_wrewind && w_live;
  assign commit = PKT && i_wcommit && !i_wrewind && w_live;
  assign rd     = i_rready && r_live;

  ita_async_fifo #(
      .W  (W),
      .AW (AW),
      .PKT(PKT)
  ) u_dut (
      .i_wclk   (i_wclk),
      .i_wrst_n (i_rst_n),
      .i_wvalid (wr),
      .i_wdata  (i_wdata),
      .o_wfull  (wfull),
      .o_wfree  (wfree),
      .i_wcommit(commit),
      .i_wrewind(rewind),
      .i_rclk   (i_rclk),
      .i_rrst_n (i_rst_n),
      .o_rvalid (rvalid),
      .o_rdata  (rdata),
      .i_rready (rd),
      .o_rlevel (rlevel)
  );

  // Write side: committed writes, speculative writes since the last commit, the mark.
  logic [CW-1:0] wcnt_r;
  logic [CW-1:0] spec_r;
  logic          mark_r;  // an entry is marked
  logic          mark_cmt_r;  // ... and committed
  logic [CW-1:0] mark_pos_r;
  logic [ W-1:0] mark_data_r;
  logic [CW-1:0] pos_now;  // position of a write in this cycle, once committed

  assign pos_now = PKT ? (wcnt_r + spec_r) : wcnt_r;

  always_ff @(posedge i_wclk) begin
    if (!i_rst_n) begin
      wcnt_r     <= '0;
      spec_r     <= '0;
      mark_r     <= 1'b0;
      mark_cmt_r <= 1'b0;
    end else begin
      if (!PKT) begin
        wcnt_r <= wcnt_r + CW'(wr);
      end else if (rewind) begin
        spec_r <= '0;
      end else if (commit) begin
        wcnt_r <= wcnt_r + spec_r + CW'(wr);
        spec_r <= '0;
      end else begin
        spec_r <= spec_r + CW'(wr);
      end
      if (wr && i_mark && !mark_r && !rewind) begin
        mark_r      <= 1'b1;
        mark_cmt_r  <= !PKT || commit;
        mark_pos_r  <= pos_now;
        mark_data_r <= i_wdata;
      end else if (mark_r && !mark_cmt_r && rewind) begin
        mark_r <= 1'b0;
      end else if (mark_r && commit) begin
        mark_cmt_r <= 1'b1;
      end
    end
  end

  // Read side: reads, the marked entry read out.
  logic [CW-1:0] rcnt_r;
  logic          mark_out_r;
  logic          pop;

  assign pop = rvalid && rd;

  always_ff @(posedge i_rclk) begin
    if (!i_rst_n) begin
      rcnt_r     <= '0;
      mark_out_r <= 1'b0;
    end else begin
      rcnt_r <= rcnt_r + CW'(pop);
      if (pop && mark_r && mark_cmt_r && (rcnt_r == mark_pos_r)) begin
        mark_out_r <= 1'b1;
      end
    end
  end

  // Properties, over registers of both sides, at every step once both sides are live.
  logic [CW-1:0] occ;
  logic          check;

  assign occ   = wcnt_r - rcnt_r;
  assign check = w_live && r_live;

  always_comb begin
    if (check && i_rst_n) begin
      p_occ : assert (32'(occ) <= DEPTH + 1);
      p_valid : assert (!rvalid || (occ != '0));
      p_wfree : assert (32'(wfree) + 32'(occ) + 32'(spec_r) <= DEPTH + 32'(rvalid));
      p_rlevel : assert (32'(rlevel) <= 32'(occ));
      p_data :
      assert (!ORDER ||
              !(mark_r && mark_cmt_r && !mark_out_r && (rcnt_r == mark_pos_r) && rvalid) ||
              (rdata == mark_data_r));
    end
  end

`ifdef FORMAL
  // Reachability (cover task): a full FIFO, and the marked entry read out.
  always_comb begin
    if (check) begin
      c_full : cover (wfull && (32'(occ) == DEPTH + 1));
      c_mark_out : cover (mark_out_r && (occ == '0));
    end
  end
`endif

endmodule : ita_async_fifo_fv
