// ita_prs_breg: optional register at a stage boundary of the parser.
//
// Function: holds the pipeline record between two segments. i_load takes the upstream
// segment's record; with neither i_load nor i_split the record is held (a collision further
// down holds every register above it). i_split keeps the word for a second pass of the next
// segment with the tail packet removed: the next segment had a same-type collision and has
// taken the tail packet only, so the head packet goes through it one cycle later.
// Latency: one cycle. Handshakes: i_load and i_split are exclusive (asserted).
module ita_prs_breg
  import ita_cfg_pkg::*;
  import ita_prs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // Upstream segment output
    input  prs_rec_t i_rec,
    // Control from the collision logic
    input  logic     i_load,
    input  logic     i_split,
    // Record for the downstream segment
    output prs_rec_t o_rec
);

  logic     vld_r;
  logic     tact_r;
  logic     hact_r;
  prs_rec_t rec_r;

  // Control: word and packet valid bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r  <= 1'b0;
      tact_r <= 1'b0;
      hact_r <= 1'b0;
    end else if (i_load) begin
      vld_r  <= i_rec.vld;
      tact_r <= i_rec.vld & i_rec.t.act;
      hact_r <= i_rec.vld & i_rec.h.act;
    end else if (i_split) begin
      tact_r <= 1'b0;
    end
  end

  // Datapath.
  always_ff @(posedge i_clk) begin
    if (i_load && i_rec.vld) begin
      rec_r <= i_rec;
    end
  end

  always_comb begin
    o_rec       = rec_r;
    o_rec.vld   = vld_r;
    o_rec.t.act = tact_r;
    o_rec.h.act = hact_r;
  end

  a_load_split_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_split))
  else $error("ita_prs_breg: load and split in one cycle");

  a_split_two_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_split |-> vld_r && tact_r && hact_r)
  else $error("ita_prs_breg: split of a word without two packets");

  if (CFG.CORE_W > 8 * ita_cfg_pkg::MAX_CORE_B) begin : g_param_error
    $error("ita_prs_breg: core word wider than the record");
  end

endmodule : ita_prs_breg
