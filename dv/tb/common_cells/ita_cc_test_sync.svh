// ita_cc_test_sync: the reset synchronizer ita_reset_sync and the two-flop synchronizer
// ita_sync_2ff against their headers. Reset synchronizer: o_rst_n falls as soon as i_rst_n
// falls, without a clock edge (also with the clock stopped, and for a pulse shorter than a
// cycle), and rises at the second rising edge after i_rst_n rises, not before. Two-flop
// synchronizer: o_q is i_d as sampled two rising edges earlier, RST_VAL after a reset, for a
// vector whose bits change at random times.
//   +rounds=N
class ita_cc_test_sync extends ita_cc_test_base;
  virtual ita_tb_cc_ram_if #(8, 4) vif;
  int unsigned rclk_ps;
  int unsigned rounds = 200;
  logic [3:0] rst_val;

  function new(virtual ita_tb_cc_ram_if #(8, 4) vif, int unsigned rclk_ps, logic [3:0] rst_val);
    this.vif     = vif;
    this.rclk_ps = rclk_ps;
    this.rst_val = rst_val;
    name         = "sync";
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // A random point between two rising edges, away from both.
  task automatic mid_cycle();
    @(posedge vif.rclk);
    #(rclk_ps / 10 + $urandom % (rclk_ps * 8 / 10));
  endtask

  // After i_rst_n rises: low after the first rising edge, high after the second.
  task automatic check_release(string what);
    check(!vif.rs_out_n, {what, ": o_rst_n high before a clock edge"});
    @(posedge vif.rclk);
    #1;
    check(!vif.rs_out_n, {what, ": o_rst_n high after one edge"});
    @(posedge vif.rclk);
    #1;
    check(vif.rs_out_n, {what, ": o_rst_n still low after two edges"});
  endtask

  task automatic reset_sync_rounds();
    vif.rs_in_n = 1'b1;
    repeat (4) @(posedge vif.rclk);
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned kind;
      kind = $urandom % 3;
      mid_cycle();
      check(vif.rs_out_n, "o_rst_n low without a reset");
      if (kind == 2) begin
        // The clock stops, then the reset comes
        vif.rclk_run = 1'b0;
        #(rclk_ps * 3);
      end
      vif.rs_in_n = 1'b0;
      #1;
      check(!vif.rs_out_n, "o_rst_n did not fall at once with i_rst_n");
      if (kind == 0) begin
        #(10 + $urandom % (rclk_ps / 4));  // a pulse shorter than a cycle
      end else if (kind == 1) begin
        repeat ($urandom % 5) @(posedge vif.rclk);
        mid_cycle();
      end else begin
        #(rclk_ps * (1 + $urandom % 4));
        check(!vif.rs_out_n, "o_rst_n rose while the clock was stopped");
      end
      vif.rs_in_n = 1'b1;
      #1;
      if (kind == 2) begin
        #(rclk_ps * 2);
        check(!vif.rs_out_n, "o_rst_n rose without a clock edge");
        vif.rclk_run = 1'b1;
      end
      check_release((kind == 0) ? "short pulse" : (kind == 1) ? "reset" : "stopped clock");
    end
  endtask

  task automatic sync_2ff_run();
    logic [3:0] s1;
    logic [3:0] s2;
    vif.s2_d     = '0;
    vif.s2_rst_n = 1'b0;
    @(posedge vif.rclk);
    #1;
    check(vif.s2_q == rst_val, $sformatf("o_q %h after reset, RST_VAL %h", vif.s2_q, rst_val));
    vif.s2_rst_n = 1'b1;
    // sampled values: s1 at the last edge, s2 at the edge before
    s1 = rst_val;
    s2 = rst_val;
    for (int unsigned c = 0; c < rounds * 20; c++) begin
      @(posedge vif.rclk);
      // The edge samples i_d; o_q takes what the previous edge sampled
      s2 = s1;
      s1 = vif.s2_d;
      #1;
      check(vif.s2_q == s2, $sformatf("o_q %h, expected %h (i_d two edges before)", vif.s2_q, s2));
      // i_d changes at a random point of the cycle, some bits at a time
      #($urandom % (rclk_ps - 10));
      vif.s2_d = vif.s2_d ^ 4'($urandom & $urandom);
      if ($urandom % 400 == 0) begin
        vif.s2_rst_n = 1'b0;
        @(posedge vif.rclk);
        #1;
        check(vif.s2_q == rst_val, "o_q not RST_VAL after a reset edge");
        vif.s2_rst_n = 1'b1;
        s1 = rst_val;
        s2 = rst_val;
      end
    end
  endtask

  virtual task run();
    vif.rclk_run = 1'b1;
    vif.rs_in_n  = 1'b0;
    #(rclk_ps * 3);
    sync_2ff_run();
    reset_sync_rounds();
  endtask
endclass : ita_cc_test_sync
