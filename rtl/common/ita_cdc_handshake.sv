// ita_cdc_handshake: one W-bit transfer at a time from the i_src_clk to the i_dst_clk domain.
//
// Function: i_src_vld & o_src_rdy captures i_src_data and toggles a request level; the
// destination sees the toggle through two flops, pulses o_dst_vld for one cycle and holds
// o_dst_data until the next transfer; the acknowledge toggle returns through two flops and
// raises o_src_rdy again. The data register is stable from capture until acknowledge, so it
// crosses as a quasi-static bus.
// Latency: o_dst_vld 3 to 4 destination cycles after the source handshake; o_src_rdy again
// 2 to 3 source cycles after the o_dst_vld pulse (the acknowledge toggles with that pulse).
// Reset: either side's reset also resets the other side (through a reset synchronizer), so a
// transfer in flight is dropped whole, never delivered twice or half.
module ita_cdc_handshake #(
    parameter int unsigned W = 32
) (
    // Source side
    input  logic         i_src_clk,
    input  logic         i_src_rst_n,
    input  logic         i_src_vld,
    output logic         o_src_rdy,
    input  logic [W-1:0] i_src_data,
    // Destination side
    input  logic         i_dst_clk,
    input  logic         i_dst_rst_n,
    output logic         o_dst_vld,
    output logic [W-1:0] o_dst_data
);

  if (W < 1) begin : g_param_error
    $error("ita_cdc_handshake: W must be at least 1");
  end

  logic src_rst_n;  // source reset, including the destination's
  logic dst_rst_n;  // destination reset, including the source's
  logic dst_rst_in_src_n;
  logic src_rst_in_dst_n;

  ita_reset_sync u_dst_rst_to_src (
      .i_clk  (i_src_clk),
      .i_rst_n(i_dst_rst_n),
      .o_rst_n(dst_rst_in_src_n)
  );

  ita_reset_sync u_src_rst_to_dst (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_src_rst_n),
      .o_rst_n(src_rst_in_dst_n)
  );

  assign src_rst_n = i_src_rst_n & dst_rst_in_src_n;
  assign dst_rst_n = i_dst_rst_n & src_rst_in_dst_n;

  // Source side: request toggle and data capture
  logic         req_tog_r;
  logic         ack_tog_sync;
  logic [W-1:0] src_data_r;
  logic         src_take;

  assign o_src_rdy = (req_tog_r == ack_tog_sync);
  assign src_take  = i_src_vld & o_src_rdy;

  always_ff @(posedge i_src_clk) begin
    if (!src_rst_n) begin
      req_tog_r <= 1'b0;
    end else if (src_take) begin
      req_tog_r <= ~req_tog_r;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (src_take) begin
      src_data_r <= i_src_data;
    end
  end

  // Destination side: detect the toggle, capture the stable data, return the acknowledge
  logic         req_tog_sync;
  logic         req_seen_r;
  logic         dst_vld_r;
  logic [W-1:0] dst_data_r;
  logic         dst_new;

  ita_sync_2ff #(
      .W(1)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(dst_rst_n),
      .i_d    (req_tog_r),
      .o_q    (req_tog_sync)
  );

  assign dst_new = (req_tog_sync != req_seen_r);

  always_ff @(posedge i_dst_clk) begin
    if (!dst_rst_n) begin
      req_seen_r <= 1'b0;
      dst_vld_r  <= 1'b0;
    end else begin
      req_seen_r <= req_tog_sync;
      dst_vld_r  <= dst_new;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (dst_new) begin
      dst_data_r <= src_data_r;
    end
  end

  assign o_dst_vld  = dst_vld_r;
  assign o_dst_data = dst_data_r;

  ita_sync_2ff #(
      .W(1)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(src_rst_n),
      .i_d    (req_seen_r),
      .o_q    (ack_tog_sync)
  );

  // A source that drops its request before it is taken breaks the one-transfer contract.
  a_src_hold :
  assert property (@(posedge i_src_clk) disable iff (!src_rst_n)
      i_src_vld && !o_src_rdy |=> i_src_vld)
  else $error("ita_cdc_handshake: i_src_vld dropped before o_src_rdy");

endmodule : ita_cdc_handshake
