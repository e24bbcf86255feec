// ita_ctl_ta: table-access engine of the control unit, in core_clk.
//
// Function: i_start (a write of TA_CTRL) issues one ta_req_t pulse to every unit with a new
// tag and the window's table id, index, read/write, clear and write data, then waits for the
// ta_rsp_t that carries this tag (a response with another tag, from an access that timed
// out, is ignored). The access ends with the response (error as the unit flagged it) or, if
// none came, when TA_TIMEOUT core cycles have passed since the request (error, timeout flag,
// o_irq_timeout pulse). A table id that no unit owns gets no response and times out.
// o_done pulses at the end with o_err; the status and read data stay until the next start.
// Timing: the request leaves from a register the cycle after i_start; the response is taken
// from the OR of the units' registered responses; the cycle count is one 24-bit add.
// Handshakes: one access at a time; i_start only while idle (asserted).
module ita_ctl_ta
  import ita_pkg::*;
  import ita_regs_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Start from the register file (one-cycle) with the window contents
    input  logic                         i_start,
    input  table_id_e                    i_table,
    input  logic                         i_wr,
    input  logic                         i_clr,
    input  logic      [  TA_INDEX_W-1:0] i_index,
    input  logic      [   TA_DATA_W-1:0] i_wdata,
    input  logic      [TA_TIMEOUT_W-1:0] i_timeout,
    // End of the access (one-cycle), error = SLVERR
    output logic                         o_done,
    output logic                         o_err,
    // Window status and read data
    output logic                         o_busy,
    output logic      [            31:0] o_status,
    output logic      [   TA_DATA_W-1:0] o_rdata,
    // Table-access bus
    output ta_req_t                      o_ta_req,
    input  ta_rsp_t                      i_ta_rsp,
    // Timeout event pulse (irq_bit_e IRQ_TA_TIMEOUT)
    output logic                         o_irq_timeout
);

  localparam int unsigned TAG_W = TA_STATUS_TAG_W;

  logic                       busy_r;
  logic                       busy_nxt;
  logic    [       TAG_W-1:0] tag_r;
  logic    [TA_TIMEOUT_W-1:0] cnt_r;  // cycles since the request pulse
  logic    [TA_TIMEOUT_W-1:0] cnt_nxt;
  ta_req_t                    req_r;
  ta_req_t                    req_nxt;
  logic                       st_done_r;
  logic                       st_err_r;
  logic                       st_timeout_r;
  logic    [   TA_DATA_W-1:0] rdata_r;
  logic                       done_r;
  logic                       err_r;
  logic                       irq_r;

  logic                       rsp_hit;  // response of the access in flight
  logic                       timeout;  // no response within i_timeout cycles

  assign rsp_hit = busy_r && i_ta_rsp.vld && (i_ta_rsp.tag == tag_r);
  assign timeout = busy_r && !rsp_hit && (cnt_r >= i_timeout);

  always_comb begin : p_busy
    busy_nxt = busy_r;
    if (rsp_hit || timeout) busy_nxt = 1'b0;
    if (i_start) busy_nxt = 1'b1;
  end

  always_comb begin : p_cnt
    cnt_nxt = busy_r ? (cnt_r + TA_TIMEOUT_W'(1)) : '0;
  end

  // The request is a one-cycle pulse; its other fields are zero when idle so that the bus
  // carries nothing while no access starts.
  always_comb begin : p_req
    req_nxt = '0;
    if (i_start) begin
      req_nxt.vld      = 1'b1;
      req_nxt.tag      = tag_r + TAG_W'(1);
      req_nxt.wr       = i_wr;
      req_nxt.clr      = i_clr;
      req_nxt.table_id = i_table;
      req_nxt.index    = i_index;
      req_nxt.wdata    = i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      tag_r        <= '0;
      cnt_r        <= '0;
      req_r        <= '0;
      st_done_r    <= 1'b0;
      st_err_r     <= 1'b0;
      st_timeout_r <= 1'b0;
      done_r       <= 1'b0;
      err_r        <= 1'b0;
      irq_r        <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      cnt_r  <= cnt_nxt;
      req_r  <= req_nxt;
      done_r <= rsp_hit || timeout;
      err_r  <= timeout || (rsp_hit && i_ta_rsp.err);
      irq_r  <= timeout;
      if (i_start) begin
        tag_r        <= tag_r + TAG_W'(1);
        st_done_r    <= 1'b0;
        st_err_r     <= 1'b0;
        st_timeout_r <= 1'b0;
      end else if (rsp_hit) begin
        st_done_r <= 1'b1;
        st_err_r  <= i_ta_rsp.err;
      end else if (timeout) begin
        st_timeout_r <= 1'b1;
      end
    end
  end

  // Read data of the last response; zero after a timeout, so that a failed access never
  // leaves the data of an earlier one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (rsp_hit) begin
      rdata_r <= i_ta_rsp.rdata;
    end else if (timeout) begin
      rdata_r <= '0;
    end
  end

  always_comb begin : p_status
    o_status                                     = '0;
    o_status[TA_STATUS_DONE_BIT]                 = st_done_r;
    o_status[TA_STATUS_ERR_BIT]                  = st_err_r;
    o_status[TA_STATUS_TIMEOUT_BIT]              = st_timeout_r;
    o_status[TA_STATUS_TAG_LSB+:TA_STATUS_TAG_W] = tag_r;
  end

  assign o_ta_req      = req_r;
  assign o_done        = done_r;
  assign o_err         = err_r;
  assign o_busy        = busy_r;
  assign o_rdata       = rdata_r;
  assign o_irq_timeout = irq_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("ita_ctl_ta: access started while one is in flight");
  a_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_req.vld |=> !o_ta_req.vld)
  else $error("ita_ctl_ta: request longer than one cycle");
  a_req_in_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_req.vld |-> busy_r)
  else $error("ita_ctl_ta: request pulse outside an access");
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rsp_hit && timeout))
  else $error("ita_ctl_ta: access ended twice");
  // Each unit answers a request with one pulse; the bus is the OR of the units, so answers of
  // different requests (a late one with an old tag, then the awaited one) may come in
  // consecutive cycles. The same tag in two consecutive cycles is one answer held too long
  // (or two units answering one request).
  a_rsp_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ta_rsp.vld |=> !(i_ta_rsp.vld && (i_ta_rsp.tag == $past(
      i_ta_rsp.tag
  ))))
  else $error("ita_ctl_ta: response with one tag longer than one cycle");

endmodule : ita_ctl_ta
