// ita_ped_rdctx: read context of one egress port of the dispatcher.
//
// Function: holds the port's descriptor FIFO (PED_DESC_SLOTS frames, the scheduler's
// credits; walk, routing and trace fields, desc_trim) and walks one frame at a time: one read
// request per core word, in cell order, each cell's pointer taken from the head pointer or
// from the next-cell pointer BM returns with the cell's first read. A frame of a disabled
// port (transmit enable low when its walk starts) is read all the same, so that its cells are
// freed, but marked discard. Requests: o_req while the next read's pointer is known and a
// core-side FIFO credit is held (discarded frames need none; the final read of one needs room
// in the drop event queue).
// Latency: a descriptor is loaded in the cycle it arrives (idle context, empty FIFO) or in
// the cycle after the previous frame's final grant (FIFO head), and its first request is
// raised in that same load cycle: the view c_* below is the loaded descriptor during the load
// cycle and the registered walk state otherwise.
// Pointer arrival: i_nxt_arrive is known from the read tag pipeline (a register), so a port
// requests in the cycle its pointer arrives (i_nxt_ptr goes straight to o_ptr).
// Bubbles: after a frame's final read the context waits for the frame's edit plan
// (i_plan_vld, three cycles after the first grant at the soonest) and requests one slot per
// bubble it names (an egress credit each, no BM read), then goes idle.
// Handshakes: i_gnt only with o_req; o_slot_free pulses once per loaded descriptor.
module ita_ped_rdctx
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_ped_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter int unsigned PORT = 0,
    // Entries of this port in the editor's plan RAM (ita_ped_pkg::plan_frames)
    parameter int unsigned PLAN_E = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    // Dequeue responses for this port
    input logic i_dq_vld,
    input qm_pkt_t i_dq_pkt,
    input logic [SIDE_IDX_W-1:0] i_dq_sidx,  // its side RAM entry (ita_ped_side)
    // One descriptor slot freed (credit back to the scheduler)
    output logic o_slot_free,
    // Transmit enable of the port (sampled when a frame's walk starts)
    input logic i_tx_enable,
    // A core-side egress FIFO credit is held; the drop event queue has room
    input logic i_eg_avail,
    input logic i_drop_room,
    // Read request and grant
    output logic o_req,
    output cell_ptr_t o_ptr,
    output logic [1:0] o_word,
    output logic o_free,  // last read of a unicast cell: BM frees the cell
    output logic o_last,  // final read of the frame
    output ped_rd_tag_t o_tag,
    input logic i_gnt,
    // Next-cell pointer returned by BM for this port this cycle
    input logic i_nxt_arrive,
    input cell_ptr_t i_nxt_ptr,
    // The editor's plan of the frame being walked: bubble slots after its final read
    input logic i_plan_vld,
    input logic [1:0] i_plan_bub
);

  localparam int unsigned WPC = words_per_cell(CFG);
  localparam int unsigned CB = core_bytes(CFG);
  localparam int unsigned LCB = $clog2(CB);  // log2 of core bytes
  localparam int unsigned LCELL = $clog2(CELL_B);
  localparam int unsigned DW = $bits(ped_desc_t);
  // Read and cell counters in the configuration's bits (ita_ped_pkg, len_bits, ncell_bits):
  // the reads of a length of len_bits() bits fit in RW - 1 bits
  localparam int unsigned RW = len_bits(CFG) - LCB + 1;
  localparam int unsigned CW = ncell_bits(CFG);

  if (WPC < 1 || WPC > 4) begin : g_wpc_error
    $error("ita_ped_rdctx: 1 to 4 core words per cell");
  end
  if (PORT > MAX_PORTS) begin : g_port_error
    $error("ita_ped_rdctx: PORT out of range");
  end
  if (PLAN_E < 2 || PLAN_E > (1 << PLAN_IDX_W) || (PLAN_E & (PLAN_E - 1)) != 0)
  begin : g_plan_e_error
    $error("ita_ped_rdctx: PLAN_E must be a power of two from 2 to 2^PLAN_IDX_W");
  end

  // -----------------------------------------------------------------------------------------
  // Descriptor FIFO and loading
  // -----------------------------------------------------------------------------------------
  logic                                 fifo_wr;
  logic                                 fifo_wready;
  logic                                 fifo_vld;
  logic                                 fifo_pop;
  ped_desc_t                            fifo_pkt;
  ped_desc_t                            dq_desc;
  logic      [$clog2(PED_DESC_SLOTS):0] fifo_count;
  logic                                 act_r;  // a frame walk is in progress
  logic                                 bypass;  // load the arriving descriptor directly
  logic                                 load;
  ped_desc_t                            ld_pkt;

  assign bypass   = !act_r && !fifo_vld && i_dq_vld;
  assign fifo_pop = !act_r && fifo_vld;
  assign load     = bypass || fifo_pop;
  assign fifo_wr  = i_dq_vld && !bypass;
  assign dq_desc  = ped_desc(CFG, i_dq_pkt, i_dq_sidx);
  assign ld_pkt   = desc_trim(CFG, fifo_vld ? fifo_pkt : dq_desc);

  ita_sync_fifo #(
      .W(DW),
      .D(PED_DESC_SLOTS)
  ) u_desc_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_wvalid(fifo_wr),
      .o_wready(fifo_wready),
      .i_wdata (dq_desc),
      .o_rvalid(fifo_vld),
      .i_rready(fifo_pop),
      .o_rdata (fifo_pkt),
      .o_count (fifo_count)
  );

  assign o_slot_free = load;

  // Frame geometry from the length, with shifts, compares against constants and one 14-bit
  // subtract per value (in parallel, no divide): reads and cells after the first one, and
  // the same after the first read when it is granted in the load cycle. A zero length is
  // walked as one byte (the dispatcher marks such a descriptor bad).
  len_t                   ld_len;
  len_t                   ld_len_m1;  // length - 1
  len_t                   ld_len_mw;  // length - 1 - core bytes
  len_t                   ld_len_mc;  // length - 1 - cell bytes
  len_t                   ld_rem;  // reads after the first one
  len_t                   ld_rem_g;  // reads after the second one
  logic      [CELL_W-1:0] ld_crem;  // cells after the first one
  logic      [CELL_W-1:0] ld_crem_g;  // cells after the second one
  logic                   ld_last_read;  // the first read is the frame's final one
  logic                   ld_last_read_g;  // the second read is
  logic                   ld_last_cell;  // the first cell is the frame's last
  logic                   ld_last_cell_g;  // the second cell is
  byte_idx_t              ld_last_b;

  always_comb begin
    ld_len         = (ld_pkt.len == '0) ? len_t'(1) : ld_pkt.len;
    ld_len_m1      = ld_len - len_t'(1);
    ld_len_mw      = ld_len - len_t'(CB + 1);
    ld_len_mc      = ld_len - len_t'(CELL_B + 1);
    ld_rem         = ld_len_m1 >> LCB;
    ld_rem_g       = ld_len_mw >> LCB;
    ld_crem        = CELL_W'(ld_len_m1 >> LCELL);
    ld_crem_g      = CELL_W'(ld_len_mc >> LCELL);
    ld_last_read   = (ld_len <= len_t'(CB));
    ld_last_read_g = (ld_len <= len_t'(2 * CB));
    ld_last_cell   = (ld_len <= len_t'(CELL_B));
    ld_last_cell_g = (ld_len <= len_t'(2 * CELL_B));
    ld_last_b      = byte_idx_t'(ld_len_m1) & byte_idx_t'(CB - 1);
  end

  // -----------------------------------------------------------------------------------------
  // Walk state and its view in this cycle
  // -----------------------------------------------------------------------------------------
  logic disc_r;  // frame of a disabled port
  logic first_r;  // next read is the frame's first
  logic [RW-1:0] rem_r;  // reads still to issue after the next one
  logic last_read_r;  // next read is the frame's final one
  logic [CW-1:0] crem_r;  // cells after the current one
  logic last_cell_r;  // current cell is the frame's last
  logic [1:0] word_r;  // word of the current cell
  cell_ptr_t cur_ptr_r;  // current cell
  logic cur_vld_r;
  cell_ptr_t nxt_ptr_r;  // next cell, when it came back before the current one ended
  logic nxt_vld_r;
  ped_desc_t pkt_r;
  byte_idx_t last_b_r;
  logic [PLAN_IDX_W-1:0] pidx_r;  // plan RAM entry of the frame walked (sent frames in turn)

  logic c_act;
  logic c_disc;
  logic c_first;
  logic c_last_read;
  logic c_last_cell;
  logic [1:0] c_word;
  logic c_cur_vld;
  cell_ptr_t c_cur_ptr;
  ped_desc_t c_pkt;
  byte_idx_t c_last_b;
  logic [PLAN_IDX_W-1:0] c_pidx;
  logic [PLAN_IDX_W-1:0] pidx_next;

  assign c_act = act_r || load;
  assign c_disc = load ? !i_tx_enable : disc_r;
  assign c_first = load || first_r;
  assign c_last_read = load ? ld_last_read : last_read_r;
  assign c_last_cell = load ? ld_last_cell : last_cell_r;
  assign c_word = load ? 2'd0 : word_r;
  assign c_cur_vld = load || cur_vld_r;
  assign c_cur_ptr = load ? ld_pkt.head : cur_ptr_r;
  // Only the bits this context keeps (desc_trim) pass; the others are constant.
  assign c_pkt = desc_trim(CFG, load ? ld_pkt : pkt_r);
  assign c_last_b = load ? ld_last_b : last_b_r;
  // A frame that is sent takes the port's next plan RAM entry; a discarded one has no plan.
  assign pidx_next = PLAN_IDX_W'((pidx_r + 1'b1) & PLAN_IDX_W'(PLAN_E - 1));
  assign c_pidx    = (load && i_tx_enable) ? pidx_next : pidx_r;

  // Bubble tail: after the final read, until the plan is known and its bubbles are granted
  logic       tail_r;  // the frame's reads are done, bubbles may follow
  logic       pk_r;  // the frame's plan is known
  logic [1:0] bub_r;  // bubbles still to request (with pk_r)
  logic       pk_now;
  logic [1:0] bub_now;
  logic       tail_end;  // nothing (more) to do in the tail: the context goes idle

  // In a load cycle pk_r still holds the previous frame's state: the new frame's plan is not
  // known yet (a one-word frame may take its final read in its load cycle).
  assign pk_now  = (pk_r && !load) || i_plan_vld;
  assign bub_now = i_plan_vld ? i_plan_bub : bub_r;

  logic      eff_vld;  // pointer of the next read known
  cell_ptr_t eff_ptr;
  logic      nxt_in_vld;  // next cell's pointer known
  cell_ptr_t nxt_in_ptr;
  logic      end_of_cell;  // next read is the cell's last
  logic      adv;  // a read of this frame is granted
  logic      adv_cell;  // ... and it ends its cell
  logic      done;  // ... and it is the frame's final read

  // An arriving pointer is the current cell's when the context is waiting for it, otherwise
  // the next cell's (a cell of several words asks for its successor with its first read). A
  // pointer never arrives in a load cycle (asserted: only during a walk).
  assign eff_vld = c_cur_vld || i_nxt_arrive;
  assign eff_ptr = cfg_ptr(CFG, c_cur_vld ? c_cur_ptr : i_nxt_ptr);
  assign nxt_in_vld = nxt_vld_r || (c_cur_vld && i_nxt_arrive);
  assign nxt_in_ptr = cfg_ptr(CFG, nxt_vld_r ? nxt_ptr_r : i_nxt_ptr);
  assign end_of_cell = (c_word == 2'(WPC - 1)) || c_last_read;
  assign adv = i_gnt && !tail_r;
  assign adv_cell = adv && end_of_cell;
  assign done = adv && c_last_read;
  // At the final read: idle at once for a discarded frame or a known plan without bubbles.
  // In the tail: idle once the plan is known and its last bubble is granted.
  assign tail_end    = tail_r ? (pk_now && (bub_now == 2'd0 || (i_gnt && bub_now == 2'd1))) :
                                (c_disc || (pk_now && bub_now == 2'd0));

  assign o_req       = tail_r ? (pk_r && (bub_r != 2'd0) && i_eg_avail) :
                       (c_act && eff_vld && (c_disc ? (!c_last_read || i_drop_room) : i_eg_avail));
  assign o_ptr = eff_ptr;
  assign o_word = c_word;
  assign o_free = end_of_cell && !c_pkt.mcast;
  assign o_last = c_last_read;

  always_comb begin
    o_tag           = '0;
    o_tag.w.vld     = 1'b1;
    o_tag.w.port    = port_t'(PORT);
    o_tag.w.sop     = c_first;
    o_tag.w.eop     = c_last_read;
    o_tag.w.discard = c_disc;
    o_tag.w.last_b  = c_last_b;
    o_tag.w.pidx    = c_pidx;
    o_tag.w.pkt     = c_pkt;
    o_tag.want_next = (c_word == 2'd0) && !c_last_cell && !tail_r;
    if (tail_r) begin
      o_tag.w.bubble   = 1'b1;
      o_tag.w.bub_last = (bub_r == 2'd1);
      o_tag.w.sop      = 1'b0;
      o_tag.w.eop      = 1'b0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------
  // Activity and pointer valid bits (control state)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r     <= 1'b0;
      cur_vld_r <= 1'b0;
      nxt_vld_r <= 1'b0;
    end else if (tail_r) begin
      act_r     <= !tail_end;
      cur_vld_r <= 1'b0;
      nxt_vld_r <= 1'b0;
    end else if (done) begin
      act_r     <= !tail_end;
      cur_vld_r <= 1'b0;
      nxt_vld_r <= 1'b0;
    end else if (adv_cell) begin
      act_r     <= 1'b1;
      cur_vld_r <= nxt_in_vld;
      nxt_vld_r <= 1'b0;
    end else begin
      act_r     <= c_act;
      cur_vld_r <= c_act && eff_vld;
      nxt_vld_r <= c_act && nxt_in_vld;
    end
  end

  // Tail and plan (control state)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= 1'b0;
      pk_r   <= 1'b0;
      bub_r  <= '0;
    end else begin
      if (tail_r) begin
        tail_r <= !tail_end;
      end else if (done) begin
        tail_r <= !tail_end;
      end
      if (load) begin
        pk_r  <= 1'b0;
        bub_r <= '0;
      end else begin
        pk_r  <= pk_now;
        bub_r <= (tail_r && i_gnt) ? bub_now - 2'd1 : bub_now;
      end
    end
  end

  // Read counters: the loaded values, one step on from them when the first read is granted
  // in the load cycle, or one step on from the registers.
  // After the final read no read is left (the bubble tail may follow): the counters say so,
  // also for a one-word frame whose only read is granted in its load cycle.
  always_ff @(posedge i_clk) begin
    if (done) begin
      rem_r       <= '1;
      last_read_r <= 1'b0;
    end else if (load) begin
      rem_r       <= RW'(adv ? ld_rem_g : ld_rem);
      last_read_r <= adv ? ld_last_read_g : ld_last_read;
    end else if (adv) begin
      rem_r       <= rem_r - RW'(1);
      last_read_r <= (rem_r == RW'(1));
    end
  end

  // Cell counters and the word within the cell
  always_ff @(posedge i_clk) begin
    if (done) begin
      crem_r      <= '1;
      last_cell_r <= 1'b0;
    end else if (load) begin
      crem_r      <= CW'(adv_cell ? ld_crem_g : ld_crem);
      last_cell_r <= adv_cell ? ld_last_cell_g : ld_last_cell;
    end else if (adv_cell) begin
      crem_r      <= crem_r - CW'(1);
      last_cell_r <= (crem_r == CW'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv_cell) begin
      word_r <= '0;
    end else if (adv) begin
      word_r <= c_word + 2'd1;
    end else if (load) begin
      word_r <= '0;
    end
  end

  // Frame fields (datapath, loaded once per frame)
  always_ff @(posedge i_clk) begin
    if (load) begin
      disc_r   <= !i_tx_enable;
      pkt_r    <= desc_trim(CFG, ld_pkt);
      last_b_r <= ld_last_b;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load || adv) begin
      first_r <= !adv;
    end
  end

  // Plan RAM entry (control state: the editor's entries of this port are used in turn)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pidx_r <= '0;
    end else begin
      pidx_r <= c_pidx;
    end
  end

  // Pointers (datapath)
  always_ff @(posedge i_clk) begin
    if (adv_cell) begin
      cur_ptr_r <= nxt_in_ptr;
    end else begin
      cur_ptr_r <= eff_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (nxt_in_vld) begin
      nxt_ptr_r <= nxt_in_ptr;
    end
  end

  logic unused_count;
  assign unused_count = ^fifo_count;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // The scheduler holds one credit per slot: a descriptor never finds the FIFO full.
  a_desc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_wr |-> fifo_wready)
  else $error("ita_ped_rdctx: descriptor FIFO overflow on port %0d", PORT);

  a_gnt_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |-> o_req)
  else $error("ita_ped_rdctx: grant without request on port %0d", PORT);

  // Pointers arrive only for a frame being walked (never in a load cycle), and never while
  // one is already waiting.
  a_arrive_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nxt_arrive |-> act_r)
  else $error("ita_ped_rdctx: next-cell pointer with no frame on port %0d", PORT);

  a_arrive_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nxt_arrive |-> !nxt_vld_r)
  else $error("ita_ped_rdctx: next-cell pointer overwritten on port %0d", PORT);

  // The frame's final read ends its last cell; the counters agree with the flags.
  a_last_in_last_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_act && c_last_read |-> c_last_cell)
  else $error("ita_ped_rdctx: last read outside the last cell on port %0d", PORT);

  a_last_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r |-> (last_read_r == (rem_r == '0)))
  else $error("ita_ped_rdctx: read counter and final-read flag disagree on port %0d", PORT);

  a_last_cell_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_r |-> (last_cell_r == (crem_r == '0)))
  else $error("ita_ped_rdctx: cell counter and last-cell flag disagree on port %0d", PORT);

  // Frames are at most the configuration's largest (the aggregator truncates longer ones); a
  // store-and-forward transmit FIFO holds exactly one such frame.
  a_len_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> (32'(ld_pkt.len) <= CFG.MAX_FRAME_B))
  else $error("ita_ped_rdctx: frame of %0d bytes above the largest on port %0d", ld_pkt.len, PORT);

  a_word_in_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_act |-> (int'(c_word) < WPC))
  else $error("ita_ped_rdctx: word index beyond the cell on port %0d", PORT);

  // The plan comes once per frame walk, never for an idle context or a discarded frame.
  a_plan_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plan_vld |-> act_r && !disc_r && !pk_r)
  else $error("ita_ped_rdctx: edit plan outside a frame walk on port %0d", PORT);

  a_tail_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r |-> !c_last_read && act_r)
  else $error("ita_ped_rdctx: bubble tail with reads left on port %0d", PORT);

  a_no_next_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !act_r |-> !nxt_vld_r && !cur_vld_r)
  else $error("ita_ped_rdctx: pointer held with no frame on port %0d", PORT);

endmodule : ita_ped_rdctx
