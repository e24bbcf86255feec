// ita_obs_cap_store: record storage of the capture buffer: frame ring, record slots, entry
// map, byte and metadata RAMs, and their table reads.
//
// Function: the frame ring holds, in frame order, every frame between its parse result or
// its first cell word and its join (DESC_CREDITS entries): the parse-side match bits, port
// and timestamp bits (written at P2, field pointer) and the frame's record slot (written at
// its first cell word, slot pointer). The byte RAM has NE + NS slots of cap_words(CFG) core
// words; the NS = DESC_CREDITS spare slots start free, slot NS + e belongs to entry e. A
// frame's first cell word (A1) takes the lowest free slot and its first cap_words cell words
// are written into it; the frame holds the slot to its join. As every frame holding a slot
// is in the ring, a free slot always exists (asserted). At J1 the ring's head is the joined
// frame: a commit points entry i_entry at the frame's slot, writes its metadata, sets VALID
// and returns the entry's old slot; otherwise the frame's slot returns. i_clear clears every
// VALID bit. Table reads: i_rd in cycle 1, o_rd_meta and o_rd_chunk in cycle 2 (bytes at or
// past the record's byte count zero; an entry without VALID zero).
// Latency: cell word on the tap to its RAM write 1 cycle; J1 commit visible from the next
// cycle; read 1 cycle. Handshakes: none; the ring cannot overflow (asserted).
module ita_obs_cap_store
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_EDGE,
    localparam int unsigned NE  = CFG.CAPTURE,
    localparam int unsigned EW  = idx_w(NE),
    localparam int unsigned NT  = cap_trig_words(CFG)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Capture tap of the buffer manager (cell words) and its data word
    input  logic                          i_tap_wvld,
    input  logic                          i_tap_wfirst,
    input  logic      [   CFG.CORE_W-1:0] i_tap_data,
    // P2: parse-side match of the next frame
    input  logic                          i_p_vld,
    input  logic      [           NT-1:0] i_p_match,
    input  port_t                         i_p_port,
    input  logic      [ CAP_TS_CHK_W-1:0] i_p_ts,
    // J1: the joined frame (the ring's head), commit to an entry
    input  logic                          i_j_vld,
    output logic      [           NT-1:0] o_j_pmatch,    // its parse-side match bits
    output port_t                         o_j_port,
    output logic      [ CAP_TS_CHK_W-1:0] o_j_ts,
    output logic                          o_j_has_slot,  // its bytes are in a slot
    output logic                          o_j_ready,     // both halves of it are written
    input  logic                          i_commit,
    input  logic      [           EW-1:0] i_entry,
    input  cap_meta_t                     i_meta,
    input  logic                          i_clear,
    // Table reads
    input  logic                          i_rd,
    input  logic      [           EW-1:0] i_rd_entry,
    input  logic      [  CAP_CHUNK_W-1:0] i_rd_chunk,
    output cap_meta_t                     o_rd_meta,
    output logic      [CAP_CHUNK_B*8-1:0] o_rd_chunk
);

  localparam int unsigned NS = cap_spare(CFG);
  localparam int unsigned NP = NE + NS;  // record slots
  localparam int unsigned SW = idx_w(NP);
  localparam int unsigned WPR = cap_words(CFG);  // core words of a record
  localparam int unsigned WW = idx_w(WPR);
  localparam int unsigned CPW = core_bytes(CFG) / CAP_CHUNK_B;  // chunks of a core word
  localparam int unsigned CW = idx_w(CPW);
  localparam int unsigned BAW = SW + WW;  // byte RAM address {slot, word}
  localparam int unsigned RD = DESC_CREDITS;  // frame ring entries
  localparam int unsigned RW = $clog2(RD);

  localparam int unsigned CB = core_bytes(CFG);
  localparam bit SIZES_OK = (NE >= 2) && ((NE & (NE - 1)) == 0) && (NE <= (1 << 16)) &&
      (NS >= RD) && ((RD & (RD - 1)) == 0) && (CB >= CAP_CHUNK_B) && (CB <= CAP_REC_B / 2) &&
      ((WPR & (WPR - 1)) == 0) && (WPR * CPW == (1 << CAP_CHUNK_W));

  if (!cfg_check(CFG) || !SIZES_OK) begin : g_cfg_error
    $error("ita_obs_cap_store: capture configuration not supported");
  end

  // Lowest set bit of a free-slot vector (0 when none is set).
  function automatic logic [SW-1:0] lowest(logic [NP-1:0] v);
    lowest = '0;
    for (int i = NP - 1; i >= 0; i--) begin
      if (v[i]) lowest = SW'(i);
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // A1: the tap's cell word registered; slot of the frame, word within it
  // -----------------------------------------------------------------------------------------
  logic                  a_vld_r;
  logic                  a_first_r;
  logic [CFG.CORE_W-1:0] a_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_vld_r <= 1'b0;
    end else begin
      a_vld_r <= i_tap_wvld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap_wvld) begin
      a_first_r <= i_tap_wfirst;
      a_data_r  <= i_tap_data;
    end
  end

  logic [NP-1:0] free_r;  // spare slots free
  logic [SW-1:0] map_r[NE];  // the slot of each entry
  logic [NE-1:0] valid_r;  // the entry holds a record
  logic fl_vld;  // a slot is free (always, with NS >= RD: asserted)
  logic [SW-1:0] fl_slot;  // the lowest free slot
  logic alloc;  // a frame's first cell word takes it

  assign fl_vld  = (free_r != '0);
  assign fl_slot = lowest(free_r);
  assign alloc   = a_vld_r && a_first_r && fl_vld;

  logic          cur_has_r;  // the frame in the aligner has a slot
  logic [SW-1:0] cur_slot_r;
  logic [  WW:0] cur_word_r;  // its next cell word, saturating at WPR
  logic          a_has;  // this cell word goes into a slot
  logic [SW-1:0] a_slot;
  logic [WW-1:0] a_word;

  always_comb begin : p_a_slot
    if (a_first_r) begin
      a_has  = fl_vld;
      a_slot = fl_slot;
      a_word = '0;
    end else begin
      a_has  = cur_has_r && (32'(cur_word_r) < WPR);
      a_slot = cur_slot_r;
      a_word = cur_word_r[WW-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_has_r  <= 1'b0;
      cur_word_r <= '0;
    end else if (a_vld_r) begin
      if (a_first_r) begin
        cur_has_r  <= fl_vld;
        cur_word_r <= (WW + 1)'(1);
      end else if (32'(cur_word_r) < WPR) begin
        cur_word_r <= cur_word_r + (WW + 1)'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_vld_r && a_first_r) begin
      cur_slot_r <= fl_slot;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Byte RAM: one cell word written per cycle, one table read
  // -----------------------------------------------------------------------------------------
  logic                  b_we;
  logic [       BAW-1:0] b_waddr;
  logic [       BAW-1:0] b_raddr;
  logic [CFG.CORE_W-1:0] b_rdata;

  // Power-up: every RAM enable is gated by the reset (registers are not yet reset in the
  // first cycles, their values are not those of a frame or a read).
  assign b_we    = i_rst_n && a_vld_r && a_has;
  assign b_waddr = {a_slot, a_word};

  ita_ram_1r1w #(
      .W (CFG.CORE_W),
      .D (NP * WPR),
      .AW(BAW)
  ) u_bytes (
      .i_clk  (i_clk),
      .i_re   (i_rst_n && i_rd),
      .i_raddr(b_raddr),
      .o_rdata(b_rdata),
      .i_we   (b_we),
      .i_waddr(b_waddr),
      .i_wdata(a_data_r)
  );

  // -----------------------------------------------------------------------------------------
  // Frame ring: field half written at P2, slot half at the first cell word, read at J1.
  // Pointers carry a wrap bit; the read pointer never passes the writes.
  // -----------------------------------------------------------------------------------------
  logic  [          NT-1:0] r_pm                                                              [RD];
  port_t                    r_port                                                            [RD];
  logic  [CAP_TS_CHK_W-1:0] r_ts                                                              [RD];
  logic  [          RD-1:0] r_has_r;
  logic  [          SW-1:0] r_slot                                                            [RD];
  logic  [            RW:0] fp_r;  // next field half
  logic  [            RW:0] sp_r;  // next slot half
  logic  [            RW:0] rp_r;  // the ring's head (next join)

  logic                     j_rel;  // J1 returns a slot (the old one of a commit, or its own)
  logic  [          SW-1:0] j_rel_slot;
  logic  [          RW-1:0] rpi;

  assign rpi = rp_r[RW-1:0];
  assign o_j_ready = (rp_r != fp_r) && (rp_r != sp_r);
  assign o_j_pmatch = r_pm[rpi];
  assign o_j_port = r_port[rpi];
  assign o_j_ts = r_ts[rpi];
  assign o_j_has_slot = o_j_ready && r_has_r[rpi];
  assign j_rel = i_j_vld && (i_commit || o_j_has_slot);
  assign j_rel_slot = i_commit ? map_r[i_entry] : r_slot[rpi];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fp_r <= '0;
      sp_r <= '0;
      rp_r <= '0;
    end else begin
      if (i_p_vld) fp_r <= fp_r + (RW + 1)'(1);
      if (a_vld_r && a_first_r) sp_r <= sp_r + (RW + 1)'(1);
      if (i_j_vld) rp_r <= rp_r + (RW + 1)'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p_vld) begin
      r_pm[fp_r[RW-1:0]]   <= i_p_match;
      r_port[fp_r[RW-1:0]] <= i_p_port;
      r_ts[fp_r[RW-1:0]]   <= i_p_ts;
    end
    if (a_vld_r && a_first_r) begin
      r_slot[sp_r[RW-1:0]] <= fl_slot;
    end
  end

  // A frame's slot flag, set at its first cell word (0 only if no slot was free, which the
  // slot count rules out: asserted).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_has_r <= '0;
    end else begin
      if (a_vld_r && a_first_r) r_has_r[sp_r[RW-1:0]] <= fl_vld;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Entry map, VALID bits, free spare slots (one taken and one returned per cycle)
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < NE; e++) map_r[e] <= SW'(NS + e);
    end else if (i_commit) begin
      map_r[i_entry] <= r_slot[rpi];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
    end else if (i_commit) begin
      valid_r[i_entry] <= 1'b1;
    end
  end

  // The slot taken is free and the slot returned is held, so the two never coincide.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned k = 0; k < NP; k++) free_r[k] <= (k < NS);
    end else begin
      if (alloc) free_r[fl_slot] <= 1'b0;
      if (j_rel) free_r[j_rel_slot] <= 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Metadata RAM and the table reads
  // -----------------------------------------------------------------------------------------
  cap_meta_t                   m_rdata;
  logic                        rd_valid_r;
  logic      [CAP_CHUNK_W-1:0] rd_chunk_r;

  assign b_raddr = {map_r[i_rd_entry], i_rd_chunk[CAP_CHUNK_W-1-:WW]};

  // At least CNT_RAM_MIN_D words (register-file tiles); the words past NE are never addressed.
  localparam int unsigned MD = ram_min_depth(NE);
  localparam int unsigned MAW = idx_w(MD);

  ita_ram_1r1w #(
      .W ($bits(cap_meta_t)),
      .D (MD),
      .AW(MAW)
  ) u_meta (
      .i_clk  (i_clk),
      .i_re   (i_rst_n && i_rd),
      .i_raddr(MAW'(i_rd_entry)),
      .o_rdata(m_rdata),
      .i_we   (i_rst_n && i_commit),
      .i_waddr(MAW'(i_entry)),
      .i_wdata(i_meta)
  );

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      rd_valid_r <= valid_r[i_rd_entry];
      rd_chunk_r <= i_rd_chunk;
    end
  end

  always_comb begin : p_rd_out
    logic [CW-1:0] sub;
    o_rd_meta  = rd_valid_r ? m_rdata : '0;
    sub        = (CPW > 1) ? CW'(rd_chunk_r) : '0;
    o_rd_chunk = b_rdata[CAP_CHUNK_B*8*sub+:CAP_CHUNK_B*8];
    for (int unsigned i = 0; i < CAP_CHUNK_B; i++) begin
      if (!rd_valid_r || (32'(rd_chunk_r) * CAP_CHUNK_B + i >= 32'(m_rdata.cap_len))) begin
        o_rd_chunk[8*i+:8] = 8'h00;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // Slots held by the frames in the ring (for the conservation check below).
  logic [SW:0] held_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (SW + 1)'(alloc) - (SW + 1)'(i_j_vld && o_j_has_slot);
    end
  end

  a_field_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p_vld |->
      ((fp_r - rp_r) < (RW + 1)'(RD)))
  else $error("ita_obs_cap_store: frame ring full at a parse result");
  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_vld_r && a_first_r |->
      ((sp_r - rp_r) < (RW + 1)'(RD)))
  else $error("ita_obs_cap_store: frame ring full at a frame's first cell word");
  // Alignment: a join finds its frame's parse result and first cell word in the ring.
  a_frame_at_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_j_vld |-> o_j_ready)
  else $error("ita_obs_cap_store: join without its frame in the ring");
  // Every frame holding a slot is in the ring (at most RD - 1 besides the new one) and there
  // are NS >= RD spare slots: a frame's first cell word always finds one free.
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_vld_r && a_first_r |-> fl_vld)
  else $error("ita_obs_cap_store: a frame found no free record slot");
  a_join_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_j_vld |-> o_j_has_slot)
  else $error("ita_obs_cap_store: a joined frame without its record slot");
  a_commit_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> i_j_vld && o_j_has_slot)
  else $error("ita_obs_cap_store: commit of a frame without a slot");
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> 32'(i_entry) < NE)
  else $error("ita_obs_cap_store: commit to an entry out of range");
  a_return_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) j_rel |-> !free_r[j_rel_slot])
  else $error("ita_obs_cap_store: a free slot returned again");
  // Every spare slot has one owner: a frame in the ring or the free set (the entries hold NE).
  a_slots_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      free_r
  )) + 32'(held_r) == NS)
  else $error("ita_obs_cap_store: record slots lost or duplicated");

endmodule : ita_obs_cap_store
