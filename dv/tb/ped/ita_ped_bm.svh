// ita_ped_bm: the buffer manager as the dispatcher sees it (specification, chapters "Buffer
// manager" and "Interfaces between units", cell read): a cell store with its link entries,
// written by the bench when a frame is dequeued, and the cell read port. Each read request is
// checked against the walk the specification gives for the port's current frame (frames of a
// port in dequeue order; one read per core word, in cell order; free on the last read of each
// cell of a unicast frame; last on the frame's final read only) and answered exactly RD_LAT
// cycles later with the word, the request's port and last flag and the cell's link entry
// (garbage for the frame's last cell, whose link entry is not written). Freed cells go back to
// the pool; a multicast frame's cells go back after the final read of its last copy.
// The read hold (i_rd_hold): a one-cycle pulse driven with the response, from a register as
// BM's is, in a cycle chosen at random (hold_pct percent per cycle) once at least HOLD_GAP
// cycles have passed since the previous hold (hold_pct 100: a hold every HOLD_GAP cycles, the
// highest rate). A read request in the cycle after a hold is an error (chapter "Packet editor
// and dispatcher", Read hold).
class ita_ped_bm;
  typedef struct {
    longint                  due;
    cell_rd_rsp_t            rsp;
    logic [8*MAX_CORE_B-1:0] data;
  } rsp_t;
  typedef struct {
    longint    due;
    cell_ptr_t c;
  } ret_t;

  virtual ita_tb_ped_if vif;
  ita_ped_sb sb;
  int unsigned ncells;
  // Cell store
  logic [8*CELL_B-1:0] mem[int];
  cell_ptr_t link[int];
  int owner[int];  // cell -> buffer id, for allocated cells
  cell_ptr_t pool[$];
  ret_t ret[$];  // cells on their way back to the pool
  // Reads
  ita_ped_frame walks[NP][$];  // per port, the frames dequeued and not completely read
  rsp_t pipe[$];
  // Statistics
  int unsigned errors = 0;
  int unsigned n_reads = 0;
  int unsigned n_frees = 0;
  int unsigned n_placed = 0;
  // Read hold
  int unsigned hold_pct = 0;
  int unsigned n_hold = 0;  // holds driven
  int unsigned n_hold_busy = 0;  // holds driven while a frame was being read
  int unsigned n_hold_viol = 0;  // read requests in the cycle after a hold
  local bit hold_prev = 0;  // a hold was driven in the previous cycle
  local bit hold_seen = 0;
  local longint t_hold = 0;

  function new(virtual ita_tb_ped_if vif, int unsigned ncells);
    this.vif    = vif;
    this.ncells = ncells;
    flush();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: buffer model: %s", vif.cyc, msg);
  endfunction

  // Every cell free, nothing in flight (a reset of the core domain).
  function void flush();
    pool.delete();
    for (int unsigned c = 0; c < ncells; c++) pool.push_back(cell_ptr_t'(c));
    owner.delete();
    ret.delete();
    pipe.delete();
    foreach (walks[p]) walks[p].delete();
    hold_prev = 0;
    hold_seen = 0;
  endfunction

  function int unsigned free_cells();
    return pool.size();
  endfunction

  function bit idle();
    if (pipe.size() != 0) return 0;
    foreach (walks[p]) if (walks[p].size() != 0) return 0;
    return 1;
  endfunction

  // Write a frame into free cells in random places; 0 when there are not enough.
  function bit place(ita_ped_buf b);
    int unsigned n;
    int unsigned idx;
    cell_ptr_t   c;
    n = b.ncells();
    if (pool.size() < n) return 0;
    b.cells.delete();
    for (int unsigned k = 0; k < n; k++) begin
      idx = $urandom_range(0, pool.size() - 1);
      c   = pool[idx];
      pool.delete(idx);
      b.cells.push_back(c);
      owner[int'(c)] = b.id;
      for (int unsigned j = 0; j < CELL_B / 4; j++) mem[int'(c)][32*j+:32] = $urandom;
      for (int unsigned j = 0; j < CELL_B && CELL_B * k + j < b.len; j++) begin
        mem[int'(c)][8*j+:8] = b.data[CELL_B*k+j];
      end
    end
    for (int unsigned k = 0; k + 1 < n; k++) link[int'(b.cells[k])] = b.cells[k+1];
    n_placed++;
    return 1;
  endfunction

  local function void give_back(cell_ptr_t c);
    if (!owner.exists(int'(c))) begin
      error($sformatf("cell %0d freed while free", c));
      return;
    end
    owner.delete(int'(c));
    ret.push_back('{due: vif.cyc + 1 + $urandom_range(0, 30), c: c});
  endfunction

  // Cells freed some cycles ago are allocatable again.
  function void tick();
    for (int i = ret.size() - 1; i >= 0; i--) begin
      if (ret[i].due <= vif.cyc) begin
        pool.push_back(ret[i].c);
        ret.delete(i);
      end
    end
  endfunction

  // The read request of this cycle.
  function void sample_req();
    cell_rd_req_t r;
    ita_ped_frame f;
    int unsigned  p;
    cell_ptr_t    c;
    bit           e_free;
    bit           e_last;
    rsp_t         o;
    string        m;
    r = vif.rd_req;
    if (hold_prev && (r.vld !== 1'b0)) begin
      n_hold_viol++;
      error($sformatf(
            "read request (port %0d cell %0d) in the cycle after a read hold", r.port, r.cell_ptr));
    end
    if (!r.vld) return;
    n_reads++;
    p = r.port;
    if (p >= NP || walks[p].size() == 0) begin
      error($sformatf("read for port %0d, which has no frame to read (cell %0d)", p, r.cell_ptr));
      return;
    end
    f      = walks[p][0];
    c      = f.b.cells[f.rd_k];
    e_last = (f.rd_n + 1 == f.words_total());
    e_free = (f.rd_w + 1 == f.words_of(f.rd_k)) && !f.b.mcast;
    m      = "";
    if (r.cell_ptr != c) m = {m, $sformatf(" cell %0d (expected %0d)", r.cell_ptr, c)};
    if (32'(r.word) != f.rd_w) m = {m, $sformatf(" word %0d (expected %0d)", r.word, f.rd_w)};
    if (r.free != e_free) m = {m, $sformatf(" free %0d", r.free)};
    if (r.last != e_last) m = {m, $sformatf(" last %0d", r.last)};
    if (!owner.exists(int'(r.cell_ptr))) m = {m, " of a free cell"};
    if (m != "") begin
      error($sformatf("%s, read %0d (cell %0d word %0d):%s", f.str(), f.rd_n, f.rd_k, f.rd_w, m));
    end
    if (f.rd_n == 0) f.t_rd_first = vif.cyc;
    if (f.rd_n == 1) f.t_rd_second = vif.cyc;
    f.t_rd.push_back(vif.cyc);
    // Response
    o.due      = vif.cyc + RD_LAT;
    o.rsp.vld  = 1'b1;
    o.rsp.port = r.port;
    o.rsp.last = r.last;
    o.rsp.next = (f.rd_k + 1 < f.b.ncells()) ? link[int'(c)] : cell_ptr_t'($urandom);
    o.data     = {(MAX_CORE_B / 4) {$urandom}};
    for (int unsigned i = 0; i < CB; i++) o.data[8*i+:8] = mem[int'(c)][8*(CB*f.rd_w+i)+:8];
    pipe.push_back(o);
    // Walk
    if (r.free && owner.exists(int'(r.cell_ptr))) begin
      n_frees++;
      give_back(r.cell_ptr);
    end
    f.rd_n++;
    f.rd_w++;
    if (f.rd_w == f.words_of(f.rd_k)) begin
      f.rd_w = 0;
      f.rd_k++;
    end
    if (f.rd_n == f.words_total()) begin
      f.t_rd_last = vif.cyc;
      void'(walks[p].pop_front());
      if (f.b.mcast) begin
        f.b.copies_left--;
        if (f.b.copies_left == 0) foreach (f.b.cells[k]) give_back(f.b.cells[k]);
      end
      sb.final_read(f);
    end
  endfunction

  // The read hold of this cycle.
  local function void drive_hold();
    bit h;
    h = (hold_pct != 0) && (!hold_seen || (vif.cyc - t_hold >= longint'(HOLD_GAP))) &&
        ($urandom_range(0, 99) < hold_pct);
    if (h) begin
      n_hold++;
      if (!idle()) n_hold_busy++;
      hold_seen = 1;
      t_hold    = vif.cyc;
    end
    hold_prev = h;
    vif.rd_hold <= h;
  endfunction

  // The response of this cycle, from a register (driven for the whole cycle).
  function void drive();
    cell_rd_rsp_t g;
    drive_hold();
    if (pipe.size() > 0 && pipe[0].due < vif.cyc) begin
      error("model: response missed its cycle");
      void'(pipe.pop_front());
    end
    if (pipe.size() > 0 && pipe[0].due == vif.cyc) begin
      vif.rd_rsp  <= pipe[0].rsp;
      vif.rd_data <= pipe[0].data;
      void'(pipe.pop_front());
    end else begin
      g = cell_rd_rsp_t'($bits(cell_rd_rsp_t)'($urandom));
      g.vld = 1'b0;
      vif.rd_rsp  <= g;
      vif.rd_data <= {(MAX_CORE_B / 4) {$urandom}};
    end
  endfunction
endclass : ita_ped_bm
