// ita_ing_rdr: row reader of the ingress aggregator (core clock).
//
// Function: takes scheduled frames in order (frame queue, then the next-frame register) and
// reads their rows, one row per cycle, from the current frame's source (ita_ing_pf shows its
// oldest two rows). When a frame's last row does not fill the packer's word (lane pointer
// plus its lanes below the word's end, tracked here as the packer will place it), the next
// frame's first row is read in the same cycle (slot 2): from another source's oldest row, or
// from the same source's second row, so the packer can issue a full word every cycle. Each
// row carries its frame position, lanes in use, the frame's last byte in the row, the error
// marks and the frame's metadata.
// Pipeline: frame queue head -> next-frame register -> current frame; rows through a source
// multiplexer into the row register (two slots) that the packer consumes. The frame
// registers load whenever they are free, the row register whenever it is free or consumed
// (also while the packer is stalled), so the reader adds no cycle between frames.
// Source reset (i_src_rst, synchronized): the frames already scheduled from that source
// lost their rows and are aborted: not started, skipped; started, completed with filler rows
// (no FIFO read) and marked in error. Frames of one source move in order, so the frames to
// abort are its first ones still queued when the reset is seen (stale_r), and the current.
// Handshakes: i_adv = the packer advances this cycle (and takes the row register if it is
// valid); frame queue valid/ready; rows per source: o_row_pop rows taken (0 to 2).
module ita_ing_rdr
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ing_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NS = num_src(CFG),
    localparam int unsigned LW = $clog2(core_lanes(CFG)),
    localparam int unsigned RB = $clog2(core_bytes(CFG))
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adv,
    input logic i_flush_ok,  // the packer may flush a word of ended frames this cycle
    // Frame queue head
    input logic i_fq_vld,
    input ing_frm_t i_fq,
    output logic o_fq_rdy,
    // Oldest two rows per source (ita_ing_pf) and rows taken
    input logic [NS-1:0] i_pkt_vld,
    input logic [NS-1:0][CFG.CORE_W-1:0] i_pkt_data,
    input logic [NS-1:0] i_pkt_vld1,
    input logic [NS-1:0][CFG.CORE_W-1:0] i_pkt_data1,
    output logic [NS-1:0][1:0] o_row_pop,
    // Source resets (synchronized levels) and frames queued per source (one-hot)
    input logic [NS-1:0] i_src_rst,
    input logic [NS-1:0] i_push,
    // Row slot 1 towards the packer: a row of the current frame
    output logic o_row_vld,
    output logic [CFG.CORE_W-1:0] o_row_data,
    output logic o_row_first,
    output logic o_row_last,
    output logic [LW-1:0] o_row_lanes_m1,  // lanes in the row minus one
    output logic [RB-1:0] o_row_end_byte,  // last frame byte (last row)
    output logic o_row_err,
    output logic o_row_trunc,
    output sop_meta_t o_row_meta,  // ts is left zero
    // Row slot 2: first row of the next frame, with a last row in slot 1 (full unless last)
    output logic o_row2_vld,
    output logic [CFG.CORE_W-1:0] o_row2_data,
    output logic o_row2_last,
    output logic [RB-1:0] o_row2_end_byte,
    output logic o_row2_err,
    output logic o_row2_trunc,
    output sop_meta_t o_row2_meta,
    // Lane pointer at which the packer places slot 1 (for its assertion)
    output logic [LW-1:0] o_row_ptr
);

  localparam int unsigned SW = src_w(CFG);
  localparam int unsigned LANES = core_lanes(CFG);
  localparam int unsigned RMW = LEN_W - RB;  // rows of a frame minus one
  // Frames of one source between the pick and the current frame: the pick register, the
  // frame queue and the next-frame register.
  localparam int unsigned QMAX = FQ_DEPTH + 2;
  localparam int unsigned QW = $clog2(QMAX + 1) + 1;

  function automatic logic [RMW-1:0] rows_m1(len_t lastpos);
    return RMW'(lastpos >> RB);
  endfunction

  function automatic sop_meta_t meta_of(ing_frm_t f);
    sop_meta_t m;
    m.src_port  = f.src;
    m.len       = f.st.lastpos + 1'b1;
    m.inj_mode  = f.inj.mode;
    m.inj_port  = f.inj.port;
    m.inj_queue = f.inj.tx_queue;
    m.trace     = f.inj.trace;
    m.trace_id  = f.inj.trace_id;
    m.ts        = '0;
    return m;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Frame registers: current (A) and next (B)
  // -----------------------------------------------------------------------------------------
  logic               cur_vld_r;
  logic     [ SW-1:0] cur_src_r;
  ing_frm_t           cur_r;
  logic     [RMW-1:0] left_r;  // rows of A after the one read now
  logic               first_r;  // A's next row is its first
  logic               abort_r;  // A aborted: its rows are filler
  logic               nxt_vld_r;
  logic     [ SW-1:0] nxt_src_r;
  ing_frm_t           nxt_r;
  logic     [ SW-1:0] fq_src;

  assign fq_src = SW'(i_fq.src);

  // Queued (picked, not yet current) and stale frames per source.
  logic [NS-1:0][QW-1:0] queued_r;
  logic [NS-1:0][QW-1:0] stale_r;
  logic                  nxt_stale;  // B would be aborted on entry
  logic                  fq_stale;  // the queue head would be aborted on entry

  always_comb begin
    nxt_stale = 1'b0;
    fq_stale  = 1'b0;
    for (int unsigned s = 0; s < NS; s++) begin
      if (nxt_src_r == SW'(s)) begin
        nxt_stale = i_src_rst[s] | (stale_r[s] != '0);
      end
      if (fq_src == SW'(s)) begin
        fq_stale = i_src_rst[s] | (stale_r[s] != '0);
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Row reads
  // -----------------------------------------------------------------------------------------
  logic          row_vld_r;
  logic          row2_vld_r;
  logic          adv_rd;  // the row register can be loaded: free, or taken by the packer
  logic          flush_now;  // the packer puts its ended frames' word out now (no row)
  logic [LW-1:0] ptr_r;  // lane pointer of the packer after the rows read so far
  logic [LW-1:0] ptr_eff;  // ... after this cycle's flush: where a row read now lands
  logic          pin_r;  // ... and whether a frame is open there
  logic          skip;  // A aborted before its first row: dropped whole
  logic          avail;
  logic          take;  // slot 1: a row of A is read
  logic          last_row;
  logic [LW-1:0] a_lanes_m1;
  logic [  LW:0] a_sum;  // ptr_eff + lanes of A's row
  logic          same;  // B is from A's source: its first row is that source's second row
  logic          b_ok;  // B's first row can be read with A's last
  logic          dbl;  // slot 2: B's first row is read too
  logic          b_one;  // B has one row
  logic          row_fills_r;  // the row register's slot 1 reaches the word's end
  logic          row_last_r;  // the row register's slot 1 is its frame's last row
  logic          late;  // slot 2 filled later: A's last row waits, B (now current) arrives
  logic          cur_one;  // the current frame has one row left

  // The packer flushes in a cycle in which it advances without a row, holds no open frame
  // (pin_r is exact then: every row read has been placed) and i_flush_ok allows it.
  assign adv_rd = i_adv | ~row_vld_r;
  assign flush_now = i_adv & ~row_vld_r & ~pin_r & i_flush_ok;
  assign ptr_eff = flush_now ? '0 : ptr_r;
  assign skip = cur_vld_r & abort_r & first_r;
  assign avail = cur_vld_r & ~skip & (abort_r | i_pkt_vld[cur_src_r]);
  assign take = adv_rd & avail;
  assign last_row = (left_r == '0);
  assign a_lanes_m1 = last_row ? cur_r.st.lastpos[RB-1:3] : LW'(LANES - 1);
  assign a_sum = {1'b0, ptr_eff} + {1'b0, a_lanes_m1} + 1'b1;
  assign same = (nxt_src_r == cur_src_r);
  assign b_ok = nxt_vld_r & ~nxt_stale & (same ? i_pkt_vld1[cur_src_r] : i_pkt_vld[nxt_src_r]);
  // A's last row ends below the word's last lane: the word needs B's head.
  assign dbl = take & last_row & ~abort_r & ~a_sum[LW] & b_ok;
  assign b_one = (rows_m1(nxt_r.st.lastpos) == '0);
  // While the packer is stalled, a last row that went into the row register without slot 2
  // (the next frame was not ready then) takes the first row of the frame that has become
  // current since, so the word is full when the packer advances.
  assign cur_one = last_row;
  assign late = row_vld_r & ~row2_vld_r & row_last_r & ~row_fills_r & ~i_adv & cur_vld_r &
      first_r & ~abort_r & i_pkt_vld[cur_src_r];

  logic take_row;  // slot 1 takes a row of the source (not a filler row)

  assign take_row = take & ~abort_r;

  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      logic pop_a;
      logic pop_b;
      pop_a        = (take_row | late) & (cur_src_r == SW'(s));
      pop_b        = dbl & (nxt_src_r == SW'(s));
      o_row_pop[s] = {1'b0, pop_a} + {1'b0, pop_b};
    end
  end

  // -----------------------------------------------------------------------------------------
  // Frame moves
  // -----------------------------------------------------------------------------------------
  logic need;  // A leaves (or is absent) this cycle
  logic cur_from_nxt;  // B becomes current (from its first row)
  logic cur_from_b2;  // B becomes current after its first row was read in slot 2
  logic cur_from_fq;  // the queue head becomes current
  logic nxt_take;  // B leaves the next-frame register
  logic nxt_from_fq;  // the queue head moves into the next-frame register

  // Frame registers move whenever they are free; a row is needed only to finish A.
  assign need         = ~cur_vld_r | skip | ((take | late) & last_row);
  assign cur_from_nxt = need & ~dbl & nxt_vld_r;
  assign cur_from_b2  = need & dbl & ~b_one;
  assign cur_from_fq  = need & i_fq_vld & ((~dbl & ~nxt_vld_r) | (dbl & b_one));
  assign nxt_take     = cur_from_nxt | dbl;
  assign nxt_from_fq  = i_fq_vld & ~cur_from_fq & (nxt_take | ~nxt_vld_r);
  assign o_fq_rdy     = cur_from_fq | nxt_from_fq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_vld_r <= 1'b0;
      left_r    <= '0;
      first_r   <= 1'b0;
      abort_r   <= 1'b0;
      nxt_vld_r <= 1'b0;
    end else begin
      if (need) begin
        cur_vld_r <= cur_from_nxt | cur_from_b2 | cur_from_fq;
      end
      if (cur_from_nxt) begin
        left_r  <= rows_m1(nxt_r.st.lastpos);
        first_r <= 1'b1;
        abort_r <= nxt_stale;
      end else if (cur_from_b2) begin
        left_r  <= rows_m1(nxt_r.st.lastpos) - 1'b1;
        first_r <= 1'b0;
        abort_r <= 1'b0;
      end else if (cur_from_fq) begin
        left_r  <= rows_m1(i_fq.st.lastpos);
        first_r <= 1'b1;
        abort_r <= fq_stale;
      end else begin
        if (take || late) begin
          left_r  <= left_r - 1'b1;
          first_r <= 1'b0;
        end
        if (cur_vld_r && i_src_rst[cur_src_r]) begin
          abort_r <= 1'b1;
        end
      end
      if (nxt_from_fq) begin
        nxt_vld_r <= 1'b1;
      end else if (nxt_take) begin
        nxt_vld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_from_nxt || cur_from_b2) begin
      cur_src_r <= nxt_src_r;
      cur_r     <= nxt_r;
    end else if (cur_from_fq) begin
      cur_src_r <= fq_src;
      cur_r     <= i_fq;
    end
    if (nxt_from_fq) begin
      nxt_src_r <= fq_src;
      nxt_r     <= i_fq;
    end
  end

  // Queued frames leave when they become current; the stale ones are the first of them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      stale_r  <= '0;
    end else begin
      for (int unsigned s = 0; s < NS; s++) begin
        logic          b_in;
        logic          q_in;
        logic [QW-1:0] q_nxt;
        b_in  = (cur_from_nxt | dbl) & (nxt_src_r == SW'(s));
        q_in  = cur_from_fq & (fq_src == SW'(s));
        q_nxt = queued_r[s] + QW'(i_push[s]) - QW'(b_in) - QW'(q_in);
        queued_r[s] <= q_nxt;
        if (i_src_rst[s]) begin
          stale_r[s] <= q_nxt;
        end else if ((b_in || q_in) && stale_r[s] != '0) begin
          stale_r[s] <= stale_r[s] - 1'b1;
        end
      end
    end
  end

  // Lane pointer as the packer will have it: a row moves it by its lanes (slot 2 adds a full
  // word); a cycle in which the packer advances without a row puts a word whose frames have
  // all ended out as it is (flush_now).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      pin_r <= 1'b0;
    end else if (take) begin
      ptr_r <= a_sum[LW-1:0];
      pin_r <= dbl ? ~b_one : ~last_row;
    end else if (late) begin
      // A full row: the pointer moves by a whole word.
      pin_r <= ~cur_one;
    end else if (flush_now) begin
      ptr_r <= '0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Row register
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_vld_r  <= 1'b0;
      row2_vld_r <= 1'b0;
    end else if (adv_rd) begin
      row_vld_r  <= take;
      row2_vld_r <= dbl;
    end else if (late) begin
      row2_vld_r <= 1'b1;
    end
  end

  logic      [CFG.CORE_W-1:0] row_data_r;
  logic                       row_first_r;
  logic      [        LW-1:0] row_lanes_m1_r;
  logic      [        RB-1:0] row_end_byte_r;
  logic                       row_err_r;
  logic                       row_trunc_r;
  sop_meta_t                  row_meta_r;
  logic      [        LW-1:0] row_ptr_r;
  logic      [CFG.CORE_W-1:0] row2_data_r;
  logic                       row2_last_r;
  logic      [        RB-1:0] row2_end_byte_r;
  logic                       row2_err_r;
  logic                       row2_trunc_r;
  sop_meta_t                  row2_meta_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      row_data_r     <= i_pkt_data[cur_src_r];
      row_first_r    <= first_r;
      row_last_r     <= last_row;
      row_lanes_m1_r <= a_lanes_m1;
      row_end_byte_r <= cur_r.st.lastpos[RB-1:0];
      row_err_r      <= cur_r.st.err | abort_r;
      row_trunc_r    <= cur_r.st.trunc;
      row_meta_r     <= meta_of(cur_r);
      row_ptr_r      <= ptr_eff;
      row_fills_r    <= a_sum[LW];
    end
  end

  always_ff @(posedge i_clk) begin
    if (dbl) begin
      row2_data_r     <= same ? i_pkt_data1[cur_src_r] : i_pkt_data[nxt_src_r];
      row2_last_r     <= b_one;
      row2_end_byte_r <= nxt_r.st.lastpos[RB-1:0];
      row2_err_r      <= nxt_r.st.err;
      row2_trunc_r    <= nxt_r.st.trunc;
      row2_meta_r     <= meta_of(nxt_r);
    end else if (late) begin
      row2_data_r     <= i_pkt_data[cur_src_r];
      row2_last_r     <= cur_one;
      row2_end_byte_r <= cur_r.st.lastpos[RB-1:0];
      row2_err_r      <= cur_r.st.err;
      row2_trunc_r    <= cur_r.st.trunc;
      row2_meta_r     <= meta_of(cur_r);
    end
  end

  assign o_row_vld       = row_vld_r;
  assign o_row_data      = row_data_r;
  assign o_row_first     = row_first_r;
  assign o_row_last      = row_last_r;
  assign o_row_lanes_m1  = row_lanes_m1_r;
  assign o_row_end_byte  = row_end_byte_r;
  assign o_row_err       = row_err_r;
  assign o_row_trunc     = row_trunc_r;
  assign o_row_meta      = row_meta_r;
  assign o_row_ptr       = row_ptr_r;
  assign o_row2_vld      = row2_vld_r;
  assign o_row2_data     = row2_data_r;
  assign o_row2_last     = row2_last_r;
  assign o_row2_end_byte = row2_end_byte_r;
  assign o_row2_err      = row2_err_r;
  assign o_row2_trunc    = row2_trunc_r;
  assign o_row2_meta     = row2_meta_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // The rows taken over all sources: slot 1 (unless aborted) and slot 2.
  logic [SW+1:0] pop_sum;

  always_comb begin
    pop_sum = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      pop_sum = pop_sum + (SW + 2)'(o_row_pop[s]);
    end
  end

  a_pop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_sum == (SW + 2)'(take_row) + (SW + 2)'(dbl) + (SW + 2)'(late))
  else $error("ita_ing_rdr: rows taken differ from the slots filled");

  for (genvar s = 0; s < NS; s++) begin : g_assert
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_row_pop[s] == 2'd0 || i_pkt_vld[s]) && (o_row_pop[s] != 2'd2 || i_pkt_vld1[s]) &&
        o_row_pop[s] != 2'd3)
    else $error("ita_ing_rdr: row taken from source %0d that it does not hold", s);
  end

  // A frame of one row fills its row (60 bytes and more): slot 1 of a double read is never a
  // first row, so one frame starts per cycle.
  a_dbl_not_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dbl |-> !first_r)
  else $error("ita_ing_rdr: double read with a first row in slot 1");

  // Slot 2 carries a full row: a frame's first row is full unless it is its only row, and a
  // frame of one row (60 bytes and more) fills it too.
  a_slot2_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!(dbl && b_one) || nxt_r.st.lastpos[RB-1:3] == LW'(LANES - 1)) &&
      (!(late && cur_one) || cur_r.st.lastpos[RB-1:3] == LW'(LANES - 1)))
  else $error("ita_ing_rdr: slot 2 row not full");

  // The row register is overwritten only when the packer has taken it.
  a_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_vld_r && !i_adv |=> row_vld_r && $stable(
      row_data_r
  ) && $stable(
      row_ptr_r
  ))
  else $error("ita_ing_rdr: row register changed before the packer took it");

  a_queued_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nxt_vld_r |-> queued_r[nxt_src_r] <= QW'(QMAX) &&
      stale_r[nxt_src_r] <= queued_r[nxt_src_r])
  else $error("ita_ing_rdr: queued frame count out of range");

  a_abort_no_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r |-> o_row_pop == '0)
  else $error("ita_ing_rdr: FIFO read for an aborted frame");

  a_src_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!cur_vld_r || 32'(cur_src_r) < NS) && (!nxt_vld_r || 32'(nxt_src_r) < NS))
  else $error("ita_ing_rdr: source index out of range");

  // A frame's rows are read from its source until its last row, without a switch.
  a_no_switch_mid_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_vld_r && !skip && !((take || late) && last_row) |=> cur_vld_r && $stable(
      cur_src_r
  ))
  else $error("ita_ing_rdr: frame switched before its last row");

endmodule : ita_ing_rdr
