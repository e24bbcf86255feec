// ita_cc_test_rams: the RAM wrappers' simulation models against their headers, with random
// accesses over every address: ita_ram_1p (a read's word one cycle later, kept until the next
// read; a write does not change o_rdata), ita_ram_1r1w with a depth that is not a power of
// two (one read and one write per cycle; a read of the address written in the same cycle
// returns the old word; o_rdata kept until the next read), ita_ram_2c (written in wclk, read
// in rclk; the test reads only words whose last write is at least two write cycles old, as
// the header asks of the owner, and no write of that word until the read is done). Only
// words written since time zero are compared (the contents are not reset).
//   +cycles=N
class ita_cc_test_rams extends ita_cc_test_base;
  virtual ita_tb_cc_ram_if #(8, 4) vif;
  int unsigned cycles = 20000;
  int unsigned d_1r1w;
  logic [7:0] m_p[int];
  logic [7:0] m_d[int];
  logic [7:0] m_c[int];
  longint c_wtime[int];  // $time of the last write of each 2c word
  int unsigned wclk_ps;
  int unsigned rclk_ps;
  int c_res_addr = -1;  // word the reader reads at its coming edge
  longint c_res_until = 0;
  int unsigned n_p = 0;
  int unsigned n_d = 0;
  int unsigned n_d_same = 0;
  int unsigned n_c = 0;
  bit c_done = 1'b0;

  function new(virtual ita_tb_cc_ram_if #(8, 4) vif, int unsigned d_1r1w, int unsigned wclk_ps,
               int unsigned rclk_ps);
    this.vif     = vif;
    this.d_1r1w  = d_1r1w;
    this.wclk_ps = wclk_ps;
    this.rclk_ps = rclk_ps;
    name         = "rams";
    void'($value$plusargs("cycles=%d", cycles));
  endfunction

  // ita_ram_1p and ita_ram_1r1w, in clk
  task automatic one_clock();
    bit p_known;
    logic [7:0] p_exp;
    bit d_known;
    logic [7:0] d_exp;
    p_known  = 1'b0;
    d_known  = 1'b0;
    vif.p_ce = 1'b0;
    vif.d_re = 1'b0;
    vif.d_we = 1'b0;
    for (int unsigned c = 0; c < cycles; c++) begin
      int a;
      int ra;
      int wa;
      @(negedge vif.clk);
      #1;
      // Outputs after the last edge
      if (p_known) begin
        check(vif.p_rdata == p_exp, $sformatf(
              "ita_ram_1p: o_rdata %h, expected %h", vif.p_rdata, p_exp));
        n_p++;
      end
      if (d_known) begin
        check(vif.d_rdata == d_exp, $sformatf(
              "ita_ram_1r1w: o_rdata %h, expected %h", vif.d_rdata, d_exp));
        n_d++;
      end
      // ita_ram_1p: a write, a read or nothing
      a           = $urandom % 16;
      vif.p_ce    = ($urandom % 4) != 0;
      vif.p_we    = ($urandom % 2) != 0;
      vif.p_addr  = 4'(a);
      vif.p_wdata = 8'($urandom);
      if (vif.p_ce && vif.p_we) begin
        m_p[a] = vif.p_wdata;
      end else if (vif.p_ce) begin
        p_known = m_p.exists(a);
        if (p_known) p_exp = m_p[a];
      end
      // ita_ram_1r1w: a read and a write, often of the same word
      ra          = $urandom % d_1r1w;
      wa          = ($urandom % 3 == 0) ? ra : $urandom % d_1r1w;
      vif.d_re    = ($urandom % 3) != 0;
      vif.d_raddr = 4'(ra);
      vif.d_we    = ($urandom % 2) != 0;
      vif.d_waddr = 4'(wa);
      vif.d_wdata = 8'($urandom);
      if (vif.d_re) begin
        d_known = m_d.exists(ra);  // the old word, before this cycle's write
        if (d_known) d_exp = m_d[ra];
        if (vif.d_we && wa == ra && d_known) n_d_same++;
      end
      if (vif.d_we) m_d[wa] = vif.d_wdata;
    end
    vif.p_ce = 1'b0;
    vif.d_re = 1'b0;
    vif.d_we = 1'b0;
  endtask

  // ita_ram_2c: writes in wclk
  task automatic c_writer();
    vif.c_we = 1'b0;
    while (!c_done) begin
      int a;
      @(negedge vif.wclk);
      #1;
      a        = $urandom % 16;
      vif.c_we = ($urandom % 3) == 0;
      // Never a write of the word being read (the owner's guarantee in the header)
      if (a == c_res_addr && $time <= c_res_until) vif.c_we = 1'b0;
      vif.c_waddr = 4'(a);
      vif.c_wdata = 8'($urandom);
      if (vif.c_we) begin
        // Takes effect at the coming rising edge
        m_c[a]     = vif.c_wdata;
        c_wtime[a] = $time + longint'(wclk_ps / 2);
      end
    end
    vif.c_we = 1'b0;
  endtask

  // ita_ram_2c: reads in rclk, of words written long enough ago
  task automatic c_reader();
    bit known;
    logic [7:0] e;
    known = 1'b0;
    vif.c_re = 1'b0;
    for (int unsigned c = 0; c < cycles; c++) begin
      int a;
      @(negedge vif.rclk);
      #1;
      if (known) begin
        check(vif.c_rdata == e, $sformatf("ita_ram_2c: o_rdata %h, expected %h", vif.c_rdata, e));
        n_c++;
      end
      a = $urandom % 16;
      vif.c_re = 1'b0;
      vif.c_raddr = 4'(a);
      if (($urandom % 2) && m_c.exists(a) && ($time - c_wtime[a] > 2 * longint'(wclk_ps))) begin
        vif.c_re = 1'b1;
        known = 1'b1;
        e = m_c[a];
        c_res_addr = a;
        c_res_until = $time + longint'(rclk_ps);
      end
    end
    vif.c_re = 1'b0;
    c_done   = 1'b1;
  endtask

  virtual task run();
    fork
      one_clock();
      c_writer();
      c_reader();
    join
    $display("rams: %0d 1p, %0d 1r1w (%0d reads of the word written that cycle), %0d 2c compares",
             n_p, n_d, n_d_same, n_c);
    check(n_p > cycles / 2 && n_d > cycles / 2 && n_d_same > 100 && n_c > cycles / 4,
          "too few compares");
  endtask
endclass : ita_cc_test_rams
