// ita_obs_hist: latency histogram front end of the observability unit.
//
// Function: for every dequeue response, latency = i_ts - i_deq_rsp.pkt.ts_enq (modulo 2^32,
// core cycles); its bin is the number of the seven edges i_edge[0..6] at or below the
// latency (0 to 7). The result is one event of the histogram bank, index {global queue id,
// bin}, one packet, no bytes.
// Latency: H1 subtraction, H2 seven compares, H3 bin count and event register: o_evt three
// cycles after the dequeue response.
// Handshakes: none; one dequeue per cycle in, one event per cycle out.
module ita_obs_hist
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Dequeue response of the queue manager and the timestamp of its cycle
    input  deq_rsp_t                  i_deq_rsp,
    input  ts_t                       i_ts,
    // Bin edges E0..E6 in core cycles
    input  ts_t      [HIST_EDGES-1:0] i_edge,
    // Event of the histogram bank
    output obs_evt_t                  o_evt
);

  localparam int unsigned QB = $clog2(CFG.NQUEUES);  // queue bits of the global queue id

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs_hist: configuration CFG fails cfg_check");
  end

  // The global queue id is port * NQUEUES + queue; NQUEUES is a power of two.
  localparam queue_t QMASK = queue_t'(CFG.NQUEUES - 1);

  function automatic qid_t qid_of(port_t p, queue_t q);
    queue_t qm;
    qm = q & QMASK;
    return (qid_t'(p) << QB) | qid_t'(qm);
  endfunction

  // H1: latency
  logic                      h1_vld_r;
  qid_t                      h1_qid_r;
  ts_t                       h1_lat_r;
  // H2: edge compares
  logic                      h2_vld_r;
  qid_t                      h2_qid_r;
  logic     [HIST_EDGES-1:0] h2_ge_r;  // bit e: latency at or above edge e
  // H3: event
  obs_evt_t                  evt_r;
  logic     [HIST_BIN_W-1:0] bin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h1_vld_r  <= 1'b0;
      h2_vld_r  <= 1'b0;
      evt_r.vld <= 1'b0;
    end else begin
      h1_vld_r  <= i_deq_rsp.vld;
      h2_vld_r  <= h1_vld_r;
      evt_r.vld <= h2_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_deq_rsp.vld) begin
      h1_qid_r <= qid_of(i_deq_rsp.port, i_deq_rsp.queue);
      h1_lat_r <= i_ts - i_deq_rsp.pkt.ts_enq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (h1_vld_r) begin
      h2_qid_r <= h1_qid_r;
      for (int unsigned e = 0; e < HIST_EDGES; e++) begin
        h2_ge_r[e] <= (h1_lat_r >= i_edge[e]);
      end
    end
  end

  always_comb begin : p_bin
    bin = '0;
    for (int unsigned e = 0; e < HIST_EDGES; e++) begin
      bin = bin + HIST_BIN_W'(h2_ge_r[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (h2_vld_r) begin
      evt_r.idx   <= OBS_IDX_W'({h2_qid_r, bin});
      evt_r.pkts  <= BULK_PKT_W'(1);
      evt_r.bytes <= '0;
    end
  end

  assign o_evt = evt_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_qid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_rsp.vld |-> (32'(i_deq_rsp.port) <= CFG.NPORTS) &&
      (32'(i_deq_rsp.queue) < CFG.NQUEUES))
  else $error("ita_obs_hist: dequeue response of a queue outside the configuration");

endmodule : ita_obs_hist
