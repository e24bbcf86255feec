// ita_ta_front: table-access front end of a unit (capture, pending access, claim, response).
//
// Function: captures a request that the unit owns (i_own) with the unit's decoded fields
// (i_fields: index, data, table select, checks) and holds it pending (o_pend) until the unit
// serves it (i_serve); a new request replaces one still pending. The wait of a pending access
// is counted while i_active (the unit's init sweep is done) and it is not served; after WAIT
// cycles the unit claims a slot: CLAIM = CLAIM_PULSE raises o_claim for one cycle, registered,
// and again every WAIT cycles of waiting; CLAIM = CLAIM_LEVEL holds o_claim from WAIT cycles
// after the capture (o_wait counts them, saturating); CLAIM_NONE never claims. A request the
// unit answers at once (i_direct, with DIRECT) is never pending.
// Latency: the response (o_rsp_*) two cycles after the serve cycle, with the tag, i_err of
// the serve cycle and, for a read without error, i_rdata of the cycle after it (i_s1_fields
// keeps the unit's read-select fields from the serve cycle to that cycle: o_s1_fields); a
// direct request is answered in the next cycle with i_direct_err and i_direct_rdata. A
// write or an error answers zero data.
// Handshakes: request and response are one-cycle pulses; every response field is zero
// between responses (the bus is an OR of the units' responses). i_serve only while o_pend.
module ita_ta_front
  import ita_common_pkg::*;
#(
    parameter int unsigned TGW = 16,  // tag bits
    parameter int unsigned FW = 1,  // captured request fields
    parameter int unsigned SW = 1,  // read-select fields of the serve cycle
    parameter int unsigned RW = 1,  // read data bits
    parameter int unsigned CLAIM = CLAIM_NONE,
    parameter int unsigned WAIT = 16,  // cycles of waiting before the claim
    parameter bit DIRECT = 1'b0,  // requests answered at once exist
    parameter int unsigned CW = (CLAIM == CLAIM_PULSE) ? $clog2(WAIT) : $clog2(WAIT + 1)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // Request of the table-access bus
    input  logic           i_own,           // a request for one of the unit's tables
    input  logic [TGW-1:0] i_tag,
    input  logic           i_wr,
    input  logic [ FW-1:0] i_fields,        // captured with the request
    input  logic           i_direct,        // answered at once, never pending (DIRECT)
    input  logic           i_direct_err,
    input  logic [ RW-1:0] i_direct_rdata,
    // Pending access
    output logic           o_pend,
    output logic           o_wr,
    output logic [ FW-1:0] o_fields,
    // Service
    input  logic           i_active,        // waiting is counted (init sweep done)
    input  logic           i_serve,         // the pending access is served in this cycle
    input  logic           i_err,           // ... and answered with err = 1
    input  logic [ SW-1:0] i_s1_fields,     // read-select fields of the serve cycle
    output logic [ SW-1:0] o_s1_fields,     // ... in the cycle after it
    input  logic [ RW-1:0] i_rdata,         // read data in the cycle after the serve cycle
    // Slot claim
    output logic           o_claim,
    output logic [ CW-1:0] o_wait,
    // Response of the table-access bus
    output logic           o_rsp_vld,
    output logic [TGW-1:0] o_rsp_tag,
    output logic           o_rsp_err,
    output logic [ RW-1:0] o_rsp_rdata
);

  if (TGW < 1 || FW < 1 || SW < 1 || RW < 1 || CLAIM > CLAIM_LEVEL || WAIT < 2 ||
      (CLAIM == CLAIM_PULSE && CW < $clog2(
          WAIT
      )) || (CLAIM != CLAIM_PULSE && CW < $clog2(
          WAIT + 1
      ))) begin : g_param_error
    $error("ita_ta_front: widths must be at least 1, CLAIM a claim mode, WAIT at least 2");
  end

  // ---------------------------------------------------------------------------------------
  // Capture and pending flag
  // ---------------------------------------------------------------------------------------
  logic           capture;  // the request becomes the pending access
  logic           pend_r;
  logic [TGW-1:0] tag_r;
  logic           wr_r;
  logic [ FW-1:0] fields_r;
  logic           waiting;

  assign capture = i_own && !(DIRECT && i_direct);
  assign waiting = pend_r && i_active && !i_serve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else begin
      pend_r <= capture || (pend_r && !i_serve);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_own) begin
      tag_r    <= i_tag;
      wr_r     <= i_wr;
      fields_r <= i_fields;
    end
  end

  assign o_pend   = pend_r;
  assign o_wr     = wr_r;
  assign o_fields = fields_r;

  // ---------------------------------------------------------------------------------------
  // Wait counter and claim
  // ---------------------------------------------------------------------------------------
  logic [CW-1:0] wait_r;

  if (CLAIM == CLAIM_PULSE) begin : g_pulse
    // Counts the cycles in which some access waits; the claim every WAIT of them.
    logic claim_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r  <= '0;
        claim_r <= 1'b0;
      end else begin
        wait_r  <= (waiting && (wait_r != CW'(WAIT - 1))) ? wait_r + CW'(1) : '0;
        claim_r <= waiting && (wait_r == CW'(WAIT - 1));
      end
    end

    assign o_claim = claim_r;
  end else if (CLAIM == CLAIM_LEVEL) begin : g_level
    // Counts the cycles since the capture in which the access waited, up to all ones.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r <= '0;
      end else if (capture) begin
        wait_r <= '0;
      end else if (waiting && (wait_r != '1)) begin
        wait_r <= wait_r + CW'(1);
      end
    end

    assign o_claim = (32'(wait_r) >= WAIT);
  end else begin : g_none
    assign wait_r  = '0;
    assign o_claim = 1'b0;
  end

  assign o_wait = wait_r;

  // ---------------------------------------------------------------------------------------
  // Response: stage 1 (the serve cycle's read data arrives), stage 2 (registered response)
  // ---------------------------------------------------------------------------------------
  logic           s1_vld_r;
  logic [TGW-1:0] s1_tag_r;
  logic           s1_err_r;
  logic           s1_rd_r;  // a read without error: the response carries data
  logic [ SW-1:0] s1_fields_r;
  logic           rsp_vld_r;
  logic [TGW-1:0] rsp_tag_r;
  logic           rsp_err_r;
  logic [ RW-1:0] rsp_rdata_r;
  logic           direct;

  assign direct = DIRECT && i_own && i_direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld_r <= 1'b0;
    end else begin
      s1_vld_r <= i_serve;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_serve) begin
      s1_tag_r    <= tag_r;
      s1_err_r    <= i_err;
      s1_rd_r     <= !wr_r && !i_err;
      s1_fields_r <= i_s1_fields;
    end
  end

  assign o_s1_fields = s1_fields_r;

  // Every field is zero between responses. A direct answer goes before a served access
  // (the control unit has one access outstanding, so the two never meet in its use).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_vld_r   <= 1'b0;
      rsp_tag_r   <= '0;
      rsp_err_r   <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      rsp_vld_r   <= 1'b0;
      rsp_tag_r   <= '0;
      rsp_err_r   <= 1'b0;
      rsp_rdata_r <= '0;
      if (direct) begin
        rsp_vld_r <= 1'b1;
        rsp_tag_r <= i_tag;
        rsp_err_r <= i_direct_err;
        if (!i_direct_err && !i_wr) begin
          rsp_rdata_r <= i_direct_rdata;
        end
      end else if (s1_vld_r) begin
        rsp_vld_r <= 1'b1;
        rsp_tag_r <= s1_tag_r;
        rsp_err_r <= s1_err_r;
        if (s1_rd_r) begin
          rsp_rdata_r <= i_rdata;
        end
      end
    end
  end

  assign o_rsp_vld   = rsp_vld_r;
  assign o_rsp_tag   = rsp_tag_r;
  assign o_rsp_err   = rsp_err_r;
  assign o_rsp_rdata = rsp_rdata_r;

  // Inputs that a configuration of the cell does not read.
  logic unused_in;
  assign unused_in = ^{i_direct, i_direct_err, i_direct_rdata, waiting};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_serve_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_serve |-> pend_r)
  else $error("ita_ta_front: access served without a pending request");
  a_direct_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) DIRECT || !(i_own && i_direct))
  else $error("ita_ta_front: direct answer without DIRECT");
  a_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_serve |-> ##2 o_rsp_vld)
  else $error("ita_ta_front: response not two cycles after the serve cycle");
  a_rsp_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_rsp_vld |-> (o_rsp_tag == '0) && !o_rsp_err && (o_rsp_rdata == '0))
  else $error("ita_ta_front: response bus not zero between responses");
  if (CLAIM == CLAIM_PULSE) begin : g_pulse_check
    a_claim_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim |-> $past(pend_r))
    else $error("ita_ta_front: claim without a waiting access");
  end

endmodule : ita_ta_front
