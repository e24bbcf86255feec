// ita_ta_front_fv: formal wrapper of the table-access front end ita_ta_front.
//
// Function: instantiates ita_ta_front with free requests, fields, serves, errors and read
// data, and checks it against an independent model of the front end's rules: a captured
// request is pending until served (a new one replaces it); the response comes two cycles
// after the serve cycle with the captured tag, the serve cycle's error and, for a read
// without error, the read data of the cycle after it, and a direct request's response in
// the next cycle; every response field is zero between responses; the claim as the claim
// mode states. Assumptions: a serve only while a request is pending; no direct request in
// the cycle after a serve (its response would meet the served one's: the control unit has
// one access outstanding). Properties (each one clocked 'assert property' of a single
// expression, read by the proof and run as concurrent SVA by the Verilator bench
// dv/tb/common_fv, beside the restated properties of ita_fv_sva_ta_front):
//   p_pend    o_pend follows the model's pending flag
//   p_held    while pending, o_wr and o_fields are the captured request's
//   p_s1      o_s1_fields in the cycle after a serve are that cycle's i_s1_fields
//   p_rsp     the response fields equal the model's expected response (zero when none)
//   p_claim   o_claim equals the model's claim (pulse: one cycle after each WAIT waiting
//             cycles; level: from WAIT waiting cycles after the capture; none: never)
//   p_wait    with CLAIM_LEVEL, o_wait counts the waiting cycles since the capture
// Claim modes: 0 none, 1 pulse, 2 level (ita_common_pkg).
module ita_ta_front_fv #(
    parameter int unsigned TGW    = 2,
    parameter int unsigned FW     = 2,
    parameter int unsigned SW     = 2,
    parameter int unsigned RW     = 2,
    parameter int unsigned CLAIM  = 1,
    parameter int unsigned WAIT   = 4,
    parameter bit          DIRECT = 1'b0,
    parameter int unsigned CW     = (CLAIM == 1) ? $clog2(WAIT) : $clog2(WAIT + 1)
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_own,
    input logic [TGW-1:0] i_tag,
    input logic           i_wr,
    input logic [ FW-1:0] i_fields,
    input logic           i_direct,
    input logic           i_direct_err,
    input logic [ RW-1:0] i_direct_rdata,
    input logic           i_active,
    input logic           i_serve,
    input logic           i_err,
    input logic [ SW-1:0] i_s1_fields,
    input logic [ RW-1:0] i_rdata
);

`ifdef FORMAL
  // The proof starts in reset; from then on reset may come at any time.
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  a_start_in_reset :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic           pend;
  logic           wr;
  logic [ FW-1:0] fields;
  logic [ SW-1:0] s1_fields;
  logic           claim;
  logic [ CW-1:0] wait_cnt;
  logic           rsp_vld;
  logic [TGW-1:0] rsp_tag;
  logic           rsp_err;
  logic [ RW-1:0] rsp_rdata;

  ita_ta_front #(
      .TGW   (TGW),
      .FW    (FW),
      .SW    (SW),
      .RW    (RW),
      .CLAIM (CLAIM),
      .WAIT  (WAIT),
      .DIRECT(DIRECT),
      .CW    (CW)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_own         (i_own),
      .i_tag         (i_tag),
      .i_wr          (i_wr),
      .i_fields      (i_fields),
      .i_direct      (i_direct),
      .i_direct_err  (i_direct_err),
      .i_direct_rdata(i_direct_rdata),
      .o_pend        (pend),
      .o_wr          (wr),
      .o_fields      (fields),
      .i_active      (i_active),
      .i_serve       (i_serve),
      .i_err         (i_err),
      .i_s1_fields   (i_s1_fields),
      .o_s1_fields   (s1_fields),
      .i_rdata       (i_rdata),
      .o_claim       (claim),
      .o_wait        (wait_cnt),
      .o_rsp_vld     (rsp_vld),
      .o_rsp_tag     (rsp_tag),
      .o_rsp_err     (rsp_err),
      .o_rsp_rdata   (rsp_rdata)
  );

  // Model: request capture and pending flag
  logic           direct;
  logic           capture;
  logic           m_pend_r;
  logic [TGW-1:0] m_tag_r;
  logic           m_wr_r;
  logic [ FW-1:0] m_fields_r;

  assign direct  = DIRECT && i_own && i_direct;
  assign capture = i_own && !direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_pend_r <= 1'b0;
    end else if (capture) begin
      m_pend_r <= 1'b1;
    end else if (i_serve) begin
      m_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_own) begin
      m_tag_r    <= i_tag;
      m_wr_r     <= i_wr;
      m_fields_r <= i_fields;
    end
  end

  // Model: expected responses. x1: served last cycle; x2: its response, due now; y: the
  // direct answer, due now.
  logic           x1_vld_r;
  logic [TGW-1:0] x1_tag_r;
  logic           x1_err_r;
  logic           x1_rd_r;
  logic [ SW-1:0] x1_s1_r;
  logic           x2_vld_r;
  logic [TGW-1:0] x2_tag_r;
  logic           x2_err_r;
  logic [ RW-1:0] x2_data_r;
  logic           y_vld_r;
  logic [TGW-1:0] y_tag_r;
  logic           y_err_r;
  logic [ RW-1:0] y_data_r;
  logic           e_vld;
  logic [TGW-1:0] e_tag;
  logic           e_err;
  logic [ RW-1:0] e_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_vld_r <= 1'b0;
      x2_vld_r <= 1'b0;
      y_vld_r  <= 1'b0;
    end else begin
      x1_vld_r <= i_serve;
      x2_vld_r <= x1_vld_r;
      y_vld_r  <= direct;
    end
  end

  always_ff @(posedge i_clk) begin
    x1_tag_r  <= m_tag_r;
    x1_err_r  <= i_err;
    x1_rd_r   <= !m_wr_r && !i_err;
    x1_s1_r   <= i_s1_fields;
    x2_tag_r  <= x1_tag_r;
    x2_err_r  <= x1_err_r;
    x2_data_r <= x1_rd_r ? i_rdata : '0;
    y_tag_r   <= i_tag;
    y_err_r   <= i_direct_err;
    y_data_r  <= (!i_direct_err && !i_wr) ? i_direct_rdata : '0;
  end

  assign e_vld  = y_vld_r || x2_vld_r;
  assign e_tag  = y_vld_r ? y_tag_r : (x2_vld_r ? x2_tag_r : '0);
  assign e_err  = y_vld_r ? y_err_r : (x2_vld_r && x2_err_r);
  assign e_data = y_vld_r ? y_data_r : (x2_vld_r ? x2_data_r : '0);

  // Model: claim
  logic        waiting;
  logic [31:0] m_run_r;  // pulse: waiting cycles of the current run, modulo WAIT
  logic        m_pulse_r;
  logic [31:0] m_since_r;  // level: waiting cycles since the capture, saturating
  logic        m_claim;

  assign waiting = m_pend_r && i_active && !i_serve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_run_r   <= '0;
      m_pulse_r <= 1'b0;
      m_since_r <= '0;
    end else begin
      m_run_r   <= !waiting ? '0 : ((m_run_r == WAIT - 1) ? '0 : m_run_r + 1);
      m_pulse_r <= waiting && (m_run_r == WAIT - 1);
      if (capture) begin
        m_since_r <= '0;
      end else if (waiting && (m_since_r < (1 << CW) - 1)) begin
        m_since_r <= m_since_r + 1;
      end
    end
  end

  assign m_claim = (CLAIM == 1) ? m_pulse_r : ((CLAIM == 2) ? (m_since_r >= WAIT) : 1'b0);

  // Rules of the environment
  a_serve_rule :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_serve || m_pend_r);
  a_direct_rule :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && x1_vld_r));

  // Properties
  p_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend == m_pend_r);

  p_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !m_pend_r || ((wr == m_wr_r) && (fields == m_fields_r)));

  p_s1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !x1_vld_r || (s1_fields == x1_s1_r));

  p_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_vld == e_vld) && (rsp_tag == e_tag) && (rsp_err == e_err) && (rsp_rdata == e_data));

  p_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim == m_claim);

  p_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (CLAIM != 2) || (32'(wait_cnt) == m_since_r));

  // Reachability (cover task): a claim, a read answered with data, a direct answer.
  c_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claim && pend);
  c_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rsp_vld && !rsp_err && (rsp_rdata != '0));

endmodule : ita_ta_front_fv
