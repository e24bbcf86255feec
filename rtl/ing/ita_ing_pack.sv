// ita_ing_pack: packer of the ingress aggregator (core clock).
//
// Function: places the rows of consecutive frames on the core bus as one stream of 8-byte
// lanes. Each frame starts on the lane after the previous frame's last lane (a lane rotation
// of each row by the lane pointer, no byte shifter), so one word carries the tail of one
// frame and the head of the next. A word goes out when its last lane is filled; when no row
// arrives, a word whose frames have all ended goes out as it is (the next frame then starts
// at lane 0), unless the bus held its word in the previous cycle. Slot 2 brings the next
// frame's first row with a last row that ends below the word's end, so the word is filled in
// the same cycle. Marks per word (ita_pkg::core_ctl_t): start lane and SOP metadata of the
// frame that starts in it (ts = i_ts as the word enters the output register), last byte and
// error marks of the frame that ends in it. One o_evt_rx per frame as its first row enters.
// Pipeline: row register in, accumulator word (lanes below the lane pointer), a two-entry
// registered output slice out: a row reaches o_core_data one or two cycles after it enters.
// Up to two rows in and one word out per cycle.
// Handshakes: o_adv = the output slice has room (registered, no path from i_core_rdy);
// valid/ready on the core bus, a word held stable until taken.
module ita_ing_pack
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned LW = $clog2(core_lanes(CFG)),
    localparam int unsigned RB = $clog2(core_bytes(CFG))
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  ts_t                        i_ts,
    // Row slot 1 from the row reader
    output logic                       o_adv,
    input  logic                       i_row_vld,
    input  logic      [CFG.CORE_W-1:0] i_row_data,
    input  logic                       i_row_first,
    input  logic                       i_row_last,
    input  logic      [        LW-1:0] i_row_lanes_m1,
    input  logic      [        RB-1:0] i_row_end_byte,
    input  logic                       i_row_err,
    input  logic                       i_row_trunc,
    input  sop_meta_t                  i_row_meta,
    // Row slot 2: the next frame's first row (full unless last), with a last row in slot 1
    input  logic                       i_row2_vld,
    input  logic      [CFG.CORE_W-1:0] i_row2_data,
    input  logic                       i_row2_last,
    input  logic      [        RB-1:0] i_row2_end_byte,
    input  logic                       i_row2_err,
    input  logic                       i_row2_trunc,
    input  sop_meta_t                  i_row2_meta,
    // Lane pointer the row reader placed slot 1 at (checked against this packer's)
    input  logic      [        LW-1:0] i_row_ptr,
    // A word of ended frames may be flushed (the row reader predicts the flush with it)
    output logic                       o_flush_ok,
    // Core bus
    output logic                       o_core_vld,
    input  logic                       i_core_rdy,
    output logic      [CFG.CORE_W-1:0] o_core_data,
    output core_ctl_t                  o_core_ctl,
    // Frame accepted onto the core bus
    output cnt_evt_t                   o_evt_rx
);

  localparam int unsigned LANES = core_lanes(CFG);
  localparam int unsigned W = CFG.CORE_W;

  // Lane j of a row rotated by ptr lanes: row lane (j - ptr) mod LANES.
  function automatic logic [W-1:0] rotate(logic [W-1:0] row, logic [LW-1:0] ptr);
    logic [W-1:0] r;
    for (int unsigned j = 0; j < LANES; j++) begin
      logic [LW-1:0] src_lane;
      src_lane    = LW'(j) - ptr;  // wraps: LANES is a power of two
      r[64*j+:64] = row[64*src_lane+:64];
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Accumulator: lanes 0 .. ptr_r-1 of the next word; ptr_r == 0 means empty
  // -----------------------------------------------------------------------------------------
  logic      [LW-1:0] ptr_r;
  logic      [LW-1:0] ptr_nxt;
  logic      [ W-1:0] acc_r;
  logic      [ W-1:0] acc_nxt;
  core_ctl_t          acc_ctl_r;
  core_ctl_t          acc_ctl_nxt;
  logic               in_frame_r;  // a frame has started and its last row not arrived
  logic               in_frame_nxt;

  // -----------------------------------------------------------------------------------------
  // Lane rotation and merge
  // -----------------------------------------------------------------------------------------
  logic      [ W-1:0] rot;  // slot 1 rotated to ptr_r
  logic      [LW-1:0] ptr2;  // lane where slot 2 starts
  logic      [ W-1:0] rot2;  // slot 2 rotated to ptr2
  logic      [ W-1:0] merged;  // accumulator, slot 1 from ptr_r, slot 2 from ptr2
  logic      [  LW:0] sum;  // ptr_r + lanes of slot 1
  logic               dbl;
  logic               fills;  // the word's last lane is filled by the rows
  logic               spills;  // ... and a row continues into the next word
  core_ctl_t          row_ctl;  // marks of slot 1, in the word where they land
  core_ctl_t          row2_ctl;  // marks of slot 2: start in the merged word, end in the next
  core_ctl_t          merged_ctl;

  assign dbl    = i_row_vld & i_row2_vld;
  assign sum    = {1'b0, ptr_r} + {1'b0, i_row_lanes_m1} + 1'b1;
  assign ptr2   = sum[LW-1:0];
  assign rot    = rotate(i_row_data, ptr_r);
  assign rot2   = rotate(i_row2_data, ptr2);
  // With slot 2 the word is always filled and slot 2's remaining lanes start the next word.
  assign fills  = sum[LW] | dbl;
  assign spills = dbl | (sum[LW] & (sum[LW-1:0] != '0));

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      if (LW'(j) < ptr_r) begin
        merged[64*j+:64] = acc_r[64*j+:64];
      end else if (dbl && LW'(j) >= ptr2) begin
        merged[64*j+:64] = rot2[64*j+:64];
      end else begin
        merged[64*j+:64] = rot[64*j+:64];
      end
    end
  end

  always_comb begin
    row_ctl           = '0;
    row_ctl.sop       = i_row_first;
    row_ctl.sop_lane  = lane_t'(ptr_r);
    row_ctl.meta      = i_row_meta;
    row_ctl.meta.ts   = '0;  // set at the output register
    row_ctl.eop       = i_row_last;
    row_ctl.eop_byte  = byte_idx_t'({i_row_end_byte[RB-1:3] + ptr_r, i_row_end_byte[2:0]});
    row_ctl.err       = i_row_last & i_row_err;
    row_ctl.err_trunc = i_row_last & i_row_trunc;
  end

  always_comb begin
    row2_ctl           = '0;
    row2_ctl.sop       = dbl;
    row2_ctl.sop_lane  = lane_t'(ptr2);
    row2_ctl.meta      = i_row2_meta;
    row2_ctl.meta.ts   = '0;
    row2_ctl.eop       = i_row2_last;
    row2_ctl.eop_byte  = byte_idx_t'({i_row2_end_byte[RB-1:3] + ptr2, i_row2_end_byte[2:0]});
    row2_ctl.err       = i_row2_last & i_row2_err;
    row2_ctl.err_trunc = i_row2_last & i_row2_trunc;
  end

  // The merged word takes its start from the accumulator, slot 1 or slot 2 (only one: a
  // frame fills at least a word) and its end from the accumulator (a tail that spilled) or
  // from slot 1 when slot 1 ends in it.
  always_comb begin
    merged_ctl = acc_ctl_r;
    if (row_ctl.sop) begin
      merged_ctl.sop      = 1'b1;
      merged_ctl.sop_lane = row_ctl.sop_lane;
      merged_ctl.meta     = row_ctl.meta;
    end else if (row2_ctl.sop) begin
      merged_ctl.sop      = 1'b1;
      merged_ctl.sop_lane = row2_ctl.sop_lane;
      merged_ctl.meta     = row2_ctl.meta;
    end
    if (row_ctl.eop && (dbl || !(sum[LW] && sum[LW-1:0] != '0))) begin
      merged_ctl.eop       = 1'b1;
      merged_ctl.eop_byte  = row_ctl.eop_byte;
      merged_ctl.err       = row_ctl.err;
      merged_ctl.err_trunc = row_ctl.err_trunc;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Word out, next accumulator
  // -----------------------------------------------------------------------------------------
  logic              emit;
  logic              flush;
  logic              slice_rdy;
  logic              ends_next;  // the last row's end lands in the next word
  logic              end_err;
  logic              end_trunc;
  logic      [W-1:0] out_data;
  core_ctl_t         out_ctl;
  byte_idx_t         end_byte;

  // No row: a word whose frames have all ended goes out as it is, unless the core bus held
  // its word in the previous cycle: then a flushed word would only wait behind it, and the
  // lanes are kept for the next frame (registered, no path from i_core_rdy).
  logic              stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= 1'b0;
    end else begin
      stalled_r <= o_core_vld & ~i_core_rdy;
    end
  end

  assign o_flush_ok = ~stalled_r;
  assign flush      = ~i_row_vld & (ptr_r != '0) & ~in_frame_r & ~stalled_r;
  assign emit       = (i_row_vld & fills) | flush;
  assign o_adv      = slice_rdy;

  always_comb begin
    ends_next = 1'b0;
    end_byte  = row_ctl.eop_byte;
    end_err   = row_ctl.err;
    end_trunc = row_ctl.err_trunc;
    if (dbl) begin
      ends_next = row2_ctl.eop;
      end_byte  = row2_ctl.eop_byte;
      end_err   = row2_ctl.err;
      end_trunc = row2_ctl.err_trunc;
    end else begin
      ends_next = row_ctl.eop & spills;
    end
  end

  always_comb begin
    out_data     = merged;
    out_ctl      = merged_ctl;
    acc_nxt      = acc_r;
    acc_ctl_nxt  = acc_ctl_r;
    ptr_nxt      = ptr_r;
    in_frame_nxt = in_frame_r;
    if (i_row_vld) begin
      ptr_nxt      = sum[LW-1:0];
      in_frame_nxt = dbl ? ~i_row2_last : ~i_row_last;
      if (fills) begin
        // Lanes past the word's end start the next word.
        acc_nxt               = dbl ? rot2 : rot;
        acc_ctl_nxt           = '0;
        acc_ctl_nxt.eop       = ends_next;
        acc_ctl_nxt.eop_byte  = end_byte;
        acc_ctl_nxt.err       = end_err & ends_next;
        acc_ctl_nxt.err_trunc = end_trunc & ends_next;
      end else begin
        acc_nxt     = merged;
        acc_ctl_nxt = merged_ctl;
      end
    end else if (flush) begin
      out_data    = acc_r;
      out_ctl     = acc_ctl_r;
      ptr_nxt     = '0;
      acc_ctl_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r      <= '0;
      in_frame_r <= 1'b0;
      acc_ctl_r  <= '0;
    end else if (slice_rdy) begin
      ptr_r      <= ptr_nxt;
      in_frame_r <= in_frame_nxt;
      acc_ctl_r  <= acc_ctl_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slice_rdy) begin
      acc_r <= acc_nxt;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Output slice: two registered entries (output and skid), no path from i_core_rdy to
  // o_adv. The timestamp of a start is taken as its word enters the output register, the
  // cycle before it is first offered, so a wait behind a stalled bus is not in it.
  // -----------------------------------------------------------------------------------------
  logic              out_vld_r;
  logic      [W-1:0] out_data_r;
  core_ctl_t         out_ctl_r;
  logic              skid_vld_r;
  logic      [W-1:0] skid_data_r;
  core_ctl_t         skid_ctl_r;
  logic              in_take;
  logic              out_take;
  logic              out_load;
  core_ctl_t         load_ctl;

  assign slice_rdy = ~skid_vld_r;
  assign in_take   = emit & slice_rdy;
  assign out_take  = out_vld_r & i_core_rdy;
  assign out_load  = ~out_vld_r | out_take;

  always_comb begin
    load_ctl         = skid_vld_r ? skid_ctl_r : out_ctl;
    load_ctl.meta.ts = i_ts;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r  <= 1'b0;
      skid_vld_r <= 1'b0;
    end else begin
      if (out_load) begin
        out_vld_r <= skid_vld_r | in_take;
      end
      if (skid_vld_r && out_load) begin
        skid_vld_r <= 1'b0;
      end else if (in_take && !out_load) begin
        skid_vld_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && (skid_vld_r || in_take)) begin
      out_data_r <= skid_vld_r ? skid_data_r : out_data;
      out_ctl_r  <= load_ctl;
    end
  end

  // The input parks in the skid entry when the output register is full and not emptied.
  always_ff @(posedge i_clk) begin
    if (in_take && !out_load) begin
      skid_data_r <= out_data;
      skid_ctl_r  <= out_ctl;
    end
  end

  assign o_core_vld  = out_vld_r;
  assign o_core_data = out_data_r;
  assign o_core_ctl  = out_ctl_r;

  // One frame starts per cycle at most: slot 1 carries a first row only without slot 2.
  cnt_evt_t evt_rx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_rx_r <= '0;
    end else begin
      evt_rx_r.vld   <= slice_rdy & i_row_vld & (i_row_first | i_row2_vld);
      evt_rx_r.idx   <= CNT_IDX_W'(i_row2_vld ? i_row2_meta.src_port : i_row_meta.src_port);
      evt_rx_r.bytes <= i_row2_vld ? i_row2_meta.len : i_row_meta.len;
    end
  end

  assign o_evt_rx = evt_rx_r;

  // -----------------------------------------------------------------------------------------
  // Assertions: core bus rules of ita_pkg::core_ctl_t, valid/ready stability
  // -----------------------------------------------------------------------------------------
  logic bus_open_r;  // a frame has started on the bus and not ended
  logic bus_take;

  assign bus_take = o_core_vld & i_core_rdy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_open_r <= 1'b0;
    end else if (bus_take) begin
      // The start, if after the end, opens the next frame; an end after the start closes it.
      bus_open_r <= o_core_ctl.sop ? !(o_core_ctl.eop && o_core_ctl.eop_byte >=
                                        {o_core_ctl.sop_lane, 3'b000}) : !o_core_ctl.eop;
    end
  end

  a_skid_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_vld_r |-> out_vld_r)
  else $error("ita_ing_pack: skid entry held with an empty output register");

  a_bus_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && !i_core_rdy |=> o_core_vld && $stable(
      o_core_data
  ) && $stable(
      o_core_ctl
  ))
  else $error("ita_ing_pack: core bus changed while not taken");

  // Every word belongs to a frame: a word while no frame is open starts one at lane 0.
  a_word_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && !bus_open_r |-> o_core_ctl.sop && o_core_ctl.sop_lane == '0)
  else $error("ita_ing_pack: word without an owning frame");

  // A start while a frame is open is the next frame after that frame's end in this word,
  // on the lane right after the end.
  a_shared_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && bus_open_r && o_core_ctl.sop |->
      o_core_ctl.eop && (o_core_ctl.sop_lane != '0) &&
      (o_core_ctl.eop_byte[BYTE_W-1:3] == o_core_ctl.sop_lane - 1'b1))
  else $error("ita_ing_pack: start in an open frame's word not after its end");

  a_sop_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && o_core_ctl.sop |-> 32'(o_core_ctl.sop_lane) < LANES)
  else $error("ita_ing_pack: start lane beyond the word");

  a_eop_byte_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && o_core_ctl.eop |-> 32'(o_core_ctl.eop_byte) < core_bytes(
      CFG
  ))
  else $error("ita_ing_pack: end byte beyond the word");

  a_err_at_eop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && (o_core_ctl.err || o_core_ctl.err_trunc) |-> o_core_ctl.eop)
  else $error("ita_ing_pack: error mark without an end");

  a_trunc_is_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_vld && o_core_ctl.err_trunc |-> o_core_ctl.err)
  else $error("ita_ing_pack: truncation mark without the error mark");

  // Never two starts in one word: not from the accumulator and a row, nor from both slots.
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_rdy && i_row_vld |->
      !(acc_ctl_r.sop && (i_row_first || dbl)) && !(i_row_first && dbl))
  else $error("ita_ing_pack: two starts in one word");

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_rdy && i_row_vld |-> !(acc_ctl_r.eop && i_row_last && !(spills && !dbl)))
  else $error("ita_ing_pack: two ends in one word");

  // Slot 2 comes only with a last row of slot 1 that ends below the word's end.
  a_slot2_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row2_vld |-> i_row_vld && i_row_last && !sum[LW])
  else $error("ita_ing_pack: slot 2 without a short last row in slot 1");

  // The row reader's lane pointer and this packer's agree.
  a_ptr_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_vld |-> i_row_ptr == ptr_r)
  else $error("ita_ing_pack: lane pointer differs from the row reader's");

  // A first row starts a frame only after the previous one ended.
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_vld |-> (i_row_first == !in_frame_r))
  else $error("ita_ing_pack: row out of frame order");

  a_flush_no_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !acc_ctl_r.sop)
  else $error("ita_ing_pack: flushed word holds the start of an open frame");

endmodule : ita_ing_pack
