// ita_ctl_axi: AXI4-Lite slave front end of the control unit, in ctrl_clk.
//
// Function: accepts AW, W and AR on independent channels in any order (one address and one
// data word held per channel, each channel back-pressured while its holding register is
// full), turns a complete write (AW and W) or a read into one register request for the
// register file in core_clk, and returns B or R from the answer. One request is in flight at
// a time; when a write and a read are both ready they alternate.
// Handshakes: AXI4-Lite valid/ready on all five channels; o_req_vld/i_req_rdy towards the
// request synchronizer (held until taken); i_rsp_vld is a one-cycle pulse from the answer
// synchronizer. A write request is started only while B is free and a read only while R is
// free, so an answer always has a place.
// Core reset: while the core domain is in reset (i_core_up low) a request is answered at
// once with SLVERR (read data 0), and a request in flight when the core domain enters reset
// is answered with SLVERR (its answer is lost in the synchronizer, which resets with it).
// Latency: request 1 cycle after the channel handshakes; B or R 1 cycle after the answer.
module ita_ctl_axi
  import ita_regs_pkg::*;
  import ita_ctl_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Core domain out of reset: a register of this clock (reset and two-flop synchronizers)
    input  logic            i_core_up,
    // AXI4-Lite write address channel
    input  logic            i_awvalid,
    output logic            o_awready,
    input  reg_addr_t       i_awaddr,
    // AXI4-Lite write data channel
    input  logic            i_wvalid,
    output logic            o_wready,
    input  reg_data_t       i_wdata,
    input  logic      [3:0] i_wstrb,
    // AXI4-Lite write response channel
    output logic            o_bvalid,
    input  logic            i_bready,
    output logic      [1:0] o_bresp,
    // AXI4-Lite read address channel
    input  logic            i_arvalid,
    output logic            o_arready,
    input  reg_addr_t       i_araddr,
    // AXI4-Lite read data channel
    output logic            o_rvalid,
    input  logic            i_rready,
    output reg_data_t       o_rdata,
    output logic      [1:0] o_rresp,
    // Register request towards core_clk (held until taken)
    output logic            o_req_vld,
    input  logic            i_req_rdy,
    output ctl_req_t        o_req,
    // Answer from core_clk (one-cycle pulse)
    input  logic            i_rsp_vld,
    input  ctl_rsp_t        i_rsp
);

  // Channel holding registers
  logic                 aw_full_r;
  logic                 aw_full_nxt;
  reg_word_addr_t       aw_addr_r;
  logic                 w_full_r;
  logic                 w_full_nxt;
  reg_data_t            w_data_r;
  logic           [3:0] w_strb_r;
  logic                 ar_full_r;
  logic                 ar_full_nxt;
  reg_word_addr_t       ar_addr_r;

  // Request in flight
  logic                 busy_r;
  logic                 busy_nxt;
  logic                 busy_wr_r;  // the request in flight is a write
  logic                 req_vld_r;
  logic                 req_vld_nxt;
  ctl_req_t             req_r;

  // Responses
  logic                 b_vld_r;
  logic                 b_vld_nxt;
  logic           [1:0] b_resp_r;
  logic           [1:0] b_resp_nxt;
  logic                 r_vld_r;
  logic                 r_vld_nxt;
  reg_data_t            r_data_r;
  reg_data_t            r_data_nxt;
  logic           [1:0] r_resp_r;
  logic           [1:0] r_resp_nxt;

  // Arbitration between a ready write and a ready read
  logic                 prio_rd_r;  // 1: the read goes first when both are ready
  logic                 wr_ready;
  logic                 rd_ready;
  logic                 start_wr;
  logic                 start_rd;
  logic                 start_fast;  // answered here at once: core domain in reset
  logic                 rsp_take;  // answer of the request in flight arrived
  logic                 abort;  // request in flight lost to a core reset

  logic                 aw_take;
  logic                 w_take;
  logic                 ar_take;

  assign o_awready = !aw_full_r;
  assign o_wready  = !w_full_r;
  assign o_arready = !ar_full_r;
  assign aw_take   = i_awvalid && o_awready;
  assign w_take    = i_wvalid && o_wready;
  assign ar_take   = i_arvalid && o_arready;

  // A write may start with its AW and W held and B free; a read with its AR held and R free.
  assign wr_ready  = aw_full_r && w_full_r && !b_vld_r;
  assign rd_ready  = ar_full_r && !r_vld_r;

  always_comb begin : p_arbitrate
    start_wr = 1'b0;
    start_rd = 1'b0;
    if (!busy_r) begin
      if (wr_ready && (!rd_ready || !prio_rd_r)) begin
        start_wr = 1'b1;
      end else if (rd_ready) begin
        start_rd = 1'b1;
      end
    end
  end

  // i_core_up is a register, so busy_r, req_vld_r and the B and R registers take a change of
  // it at the same edge: a request in flight at a core reset clears busy_r and sets its
  // response in one edge. Its answer is lost in the answer synchronizer (which resets one or
  // two cycles before i_core_up falls; ita_ctl), so none can follow the abort.
  assign start_fast = (start_wr || start_rd) && !i_core_up;
  assign rsp_take   = busy_r && !req_vld_r && i_rsp_vld;
  assign abort      = busy_r && !i_core_up;

  // Holding registers: freed when their request starts.
  always_comb begin : p_hold_nxt
    aw_full_nxt = aw_full_r;
    w_full_nxt  = w_full_r;
    ar_full_nxt = ar_full_r;
    if (aw_take) aw_full_nxt = 1'b1;
    if (w_take) w_full_nxt = 1'b1;
    if (ar_take) ar_full_nxt = 1'b1;
    if (start_wr) begin
      aw_full_nxt = 1'b0;
      w_full_nxt  = 1'b0;
    end
    if (start_rd) ar_full_nxt = 1'b0;
  end

  // Request in flight: from the start until its answer (or a core reset).
  always_comb begin : p_req_nxt
    busy_nxt    = busy_r;
    req_vld_nxt = req_vld_r;
    if (req_vld_r && i_req_rdy) req_vld_nxt = 1'b0;
    if (rsp_take || abort) begin
      busy_nxt    = 1'b0;
      req_vld_nxt = 1'b0;
    end
    if ((start_wr || start_rd) && i_core_up) begin
      busy_nxt    = 1'b1;
      req_vld_nxt = 1'b1;
    end
  end

  // B and R: set by an answer, an abort or a fast answer; cleared by the handshake.
  always_comb begin : p_b_nxt
    b_vld_nxt  = b_vld_r;
    b_resp_nxt = b_resp_r;
    if (b_vld_r && i_bready) b_vld_nxt = 1'b0;
    if ((rsp_take || abort) && busy_wr_r) begin
      b_vld_nxt  = 1'b1;
      b_resp_nxt = (rsp_take && !i_rsp.err) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
    if (start_fast && start_wr) begin
      b_vld_nxt  = 1'b1;
      b_resp_nxt = AXI_RESP_SLVERR;
    end
  end

  always_comb begin : p_r_nxt
    r_vld_nxt  = r_vld_r;
    r_data_nxt = r_data_r;
    r_resp_nxt = r_resp_r;
    if (r_vld_r && i_rready) r_vld_nxt = 1'b0;
    if ((rsp_take || abort) && !busy_wr_r) begin
      r_vld_nxt  = 1'b1;
      r_data_nxt = (rsp_take && !i_rsp.err) ? i_rsp.rdata : '0;
      r_resp_nxt = (rsp_take && !i_rsp.err) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
    if (start_fast && start_rd) begin
      r_vld_nxt  = 1'b1;
      r_data_nxt = '0;
      r_resp_nxt = AXI_RESP_SLVERR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
      busy_r    <= 1'b0;
      busy_wr_r <= 1'b0;
      req_vld_r <= 1'b0;
      b_vld_r   <= 1'b0;
      b_resp_r  <= AXI_RESP_OKAY;
      r_vld_r   <= 1'b0;
      r_data_r  <= '0;
      r_resp_r  <= AXI_RESP_OKAY;
      prio_rd_r <= 1'b0;
    end else begin
      aw_full_r <= aw_full_nxt;
      w_full_r  <= w_full_nxt;
      ar_full_r <= ar_full_nxt;
      busy_r    <= busy_nxt;
      req_vld_r <= req_vld_nxt;
      b_vld_r   <= b_vld_nxt;
      b_resp_r  <= b_resp_nxt;
      r_vld_r   <= r_vld_nxt;
      r_data_r  <= r_data_nxt;
      r_resp_r  <= r_resp_nxt;
      if (start_wr || start_rd) begin
        busy_wr_r <= start_wr;
        prio_rd_r <= start_wr;
      end
    end
  end

  // Datapath: channel contents and the request word
  always_ff @(posedge i_clk) begin
    if (aw_take) aw_addr_r <= i_awaddr[REG_ADDR_W-1:2];
    if (w_take) begin
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
    end
    if (ar_take) ar_addr_r <= i_araddr[REG_ADDR_W-1:2];
  end

  always_ff @(posedge i_clk) begin
    if (start_wr) begin
      req_r <= '{wr: 1'b1, addr: aw_addr_r, wdata: w_data_r, wstrb: w_strb_r};
    end else if (start_rd) begin
      req_r <= '{wr: 1'b0, addr: ar_addr_r, wdata: '0, wstrb: '0};
    end
  end

  assign o_req_vld = req_vld_r;
  assign o_req     = req_r;
  assign o_bvalid  = b_vld_r;
  assign o_bresp   = b_resp_r;
  assign o_rvalid  = r_vld_r;
  assign o_rdata   = r_data_r;
  assign o_rresp   = r_resp_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // AXI4-Lite: a response stays valid and stable until it is taken.
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ))
  else $error("ita_ctl_axi: B changed before BREADY");
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ))
  else $error("ita_ctl_axi: R changed before RREADY");
  // The master keeps its valids and payload until they are taken (checks the environment).
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && !o_awready |=> i_awvalid && $stable(
      i_awaddr
  ))
  else $error("ita_ctl_axi: AWVALID or AWADDR changed before AWREADY");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && !o_wready |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ))
  else $error("ita_ctl_axi: WVALID or WDATA changed before WREADY");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
  ))
  else $error("ita_ctl_axi: ARVALID or ARADDR changed before ARREADY");
  // One request at a time, and only one of write or read starts.
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_wr && start_rd))
  else $error("ita_ctl_axi: write and read started together");
  a_req_in_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_vld |-> busy_r)
  else $error("ita_ctl_axi: request presented with nothing in flight");
  // An answer arrives only for a request in flight that was taken.
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_vld && i_core_up |-> rsp_take)
  else $error("ita_ctl_axi: answer without a request in flight");
  // No answer arrives while the core domain is seen in reset (it would find nothing in flight).
  a_rsp_core_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_vld |-> i_core_up)
  else $error("ita_ctl_axi: answer while the core reset is seen");
  // An answer finds its response channel free.
  a_b_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_take && busy_wr_r |-> !b_vld_r)
  else $error("ita_ctl_axi: write answer while B is occupied");
  a_r_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_take && !busy_wr_r |-> !r_vld_r)
  else $error("ita_ctl_axi: read answer while R is occupied");

endmodule : ita_ctl_axi
