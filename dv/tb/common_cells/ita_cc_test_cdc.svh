// ita_cc_test_cdc: the handshake synchronizer ita_cdc_handshake against its header, for the
// clock pair given to the bench: every transfer taken at the source (i_src_vld and
// o_src_rdy) arrives once, in order, with its data, as a one-cycle o_dst_vld pulse 3 to 4
// destination cycles after the source handshake; o_dst_data holds until the next transfer
// (outside resets);
// o_src_rdy is low from the handshake until the transfer has been acknowledged and comes back
// within 4 source cycles of the pulse. Resets of either side or both at random times, each at
// least two cycles of the slower clock long: a transfer in flight is dropped whole (delivered
// once or not at all, never changed), the source keeps its request until taken or reset,
// and everything taken after the reset arrives.
//   +transfers=N +resets=N
class ita_cc_test_cdc extends ita_cc_test_base;
  typedef struct {
    logic [23:0] data;
    bit          pre;   // taken before a reset: may be lost
  } item_t;

  virtual ita_tb_cc_cdc_if #(24) vif;
  int unsigned src_ps;
  int unsigned dst_ps;
  int unsigned transfers = 3000;
  int unsigned resets = 0;
  item_t q[$];
  bit in_window = 1'b0;
  longint last_rst = -1;  // time of the last reset assertion
  int unsigned n_taken = 0;
  int unsigned n_got = 0;
  int unsigned n_lost = 0;
  int unsigned n_resets = 0;
  int unsigned lat_min = 99;
  int unsigned lat_max = 0;
  int unsigned ack_min = 99;
  int unsigned ack_max = 0;
  longint dcyc = 0;  // destination rising edges
  longint scyc = 0;  // source rising edges
  longint hs_dcyc[$];  // destination edges seen at each source handshake, per item in q
  longint pulse_time = -1;  // rising destination edge of the last pulse
  bit src_done = 1'b0;

  function new(virtual ita_tb_cc_cdc_if #(24) vif, int unsigned src_ps, int unsigned dst_ps);
    this.vif    = vif;
    this.src_ps = src_ps;
    this.dst_ps = dst_ps;
    name        = "cdc";
    void'($value$plusargs("transfers=%d", transfers));
    void'($value$plusargs("resets=%d", resets));
  endfunction

  task automatic count_edges();
    fork
      forever begin
        @(posedge vif.dst_clk);
        dcyc++;
      end
      forever begin
        @(posedge vif.src_clk);
        scyc++;
      end
    join_none
  endtask

  // Source: offers an item, holds it until taken (or its own reset), then maybe the next.
  task automatic source();
    int unsigned rate;
    rate = 50;
    vif.src_vld = 1'b0;
    vif.src_data = '0;
    while (n_taken < transfers) begin
      @(negedge vif.src_clk);
      #1;
      if ($urandom % 200 == 0) rate = ($urandom % 2) ? 100 : 5 + $urandom % 60;
      if (!vif.src_rst_n) begin
        vif.src_vld = 1'b0;  // the request may be withdrawn during the source's reset
        continue;
      end
      if (!vif.src_vld && !in_window && (($urandom % 100) < rate)) begin
        vif.src_vld  = 1'b1;
        vif.src_data = {8'($urandom), 16'(n_taken + 1)};
      end
      if (vif.src_vld && vif.src_rdy) begin
        // Taken at the coming edge
        item_t it;
        it.data = vif.src_data;
        @(posedge vif.src_clk);
        it.pre = in_window;  // taken around a reset: may be lost
        q.push_back(it);
        hs_dcyc.push_back(dcyc);
        n_taken++;
        #1;
        vif.src_vld = 1'b0;
        @(negedge vif.src_clk);
        #1;
        if (!in_window) check(!vif.src_rdy, "o_src_rdy high in the cycle after a handshake");
      end
    end
    src_done = 1'b1;
  endtask

  // Destination: one pulse per transfer, data held between pulses.
  task automatic sink();
    bit prev_vld;
    bit have;
    logic [23:0] last;
    prev_vld = 1'b0;
    have     = 1'b0;
    forever begin
      @(negedge vif.dst_clk);
      // A reset of either side resets the destination too; the data register is a datapath
      // register and may change during the reset (no pulse): it holds again from the next
      // transfer.
      if (!vif.dst_rst_n || in_window) begin
        prev_vld = 1'b0;
        have     = 1'b0;
        continue;
      end
      if (vif.dst_vld) begin
        int k;
        check(!prev_vld, "o_dst_vld high two cycles in a row");
        k = -1;
        foreach (q[i]) begin
          if (q[i].data == vif.dst_data) begin
            k = i;
            break;
          end
        end
        if (k < 0) begin
          error($sformatf("delivered %h: not a transfer taken and not yet delivered", vif.dst_data
                ));
        end else begin
          int unsigned lat;
          for (int i = 0; i < k; i++) begin
            if (!q[i].pre)
              error($sformatf("transfer %h lost, %h delivered after it", q[i].data, vif.dst_data));
            else n_lost++;
          end
          if (!q[k].pre) begin
            lat = 32'(dcyc - hs_dcyc[k]);
            if (lat < lat_min) lat_min = lat;
            if (lat > lat_max) lat_max = lat;
            check(lat >= 3 && lat <= 4, $sformatf(
                  "o_dst_vld %0d destination cycles after the source handshake", lat));
          end
          for (int i = 0; i <= k; i++) begin
            void'(q.pop_front());
            void'(hs_dcyc.pop_front());
          end
          n_got++;
          pulse_time = $time - longint'(dst_ps / 2);
        end
        last = vif.dst_data;
        have = 1'b1;
      end else if (have) begin
        check(vif.dst_data == last, "o_dst_data changed between transfers");
      end
      prev_vld = vif.dst_vld;
    end
  endtask

  // The acknowledge: o_src_rdy back within 4 source cycles of the pulse (counted as the
  // source rising edges after the pulse's destination edge, up to the one that raised it).
  task automatic ack_watch();
    forever begin
      @(negedge vif.src_clk);
      if (pulse_time >= 0 && vif.src_rdy && vif.src_rst_n && !in_window) begin
        int unsigned a;
        longint e;
        e = $time - longint'(src_ps / 2);
        a = 32'((e - pulse_time + longint'(src_ps) - 1) / longint'(src_ps));
        if (a < ack_min) ack_min = a;
        if (a > ack_max) ack_max = a;
        check(a <= 4, $sformatf("o_src_rdy %0d source cycles after the pulse", a));
        pulse_time = -1;
      end
      if (in_window) pulse_time = -1;
    end
  endtask

  // Reset of one side or both, at least two cycles of the slower clock long.
  task automatic reset_event();
    int unsigned kind;
    int unsigned slow_ps;
    longint len;
    slow_ps = (src_ps > dst_ps) ? src_ps : dst_ps;
    len = longint'(slow_ps) * longint'(2 + $urandom % 4) + longint'($urandom % slow_ps);
    kind = $urandom % 3;
    in_window = 1'b1;
    #($urandom % 1000);
    last_rst = $time;
    foreach (q[i]) q[i].pre = 1'b1;
    if (kind != 1) vif.src_rst_n = 1'b0;
    if (kind != 0) vif.dst_rst_n = 1'b0;
    n_resets++;
    #(len);
    vif.src_rst_n = 1'b1;
    vif.dst_rst_n = 1'b1;
    // Both sides leave their reset synchronizers, then settle
    #(longint'(slow_ps) * 6);
    // Whatever was taken before the reset and is not delivered by now is gone.
    begin
      item_t  keep[$];
      longint kd  [$];
      foreach (q[i]) begin
        if (!q[i].pre) begin
          keep.push_back(q[i]);
          kd.push_back(hs_dcyc[i]);
        end else begin
          n_lost++;
        end
      end
      q = keep;
      hs_dcyc = kd;
    end
    in_window = 1'b0;
  endtask

  virtual task run();
    vif.src_rst_n = 1'b0;
    vif.dst_rst_n = 1'b0;
    vif.src_vld   = 1'b0;
    vif.src_data  = '0;
    count_edges();
    #(longint'((src_ps > dst_ps) ? src_ps : dst_ps) * 4);
    vif.src_rst_n = 1'b1;
    vif.dst_rst_n = 1'b1;
    #(longint'((src_ps > dst_ps) ? src_ps : dst_ps) * 6);
    fork
      sink();
      ack_watch();
    join_none
    fork
      source();
      begin
        for (int unsigned i = 0; i < resets && !src_done; i++) begin
          #(longint'(src_ps) * longint'(transfers * 8 / (resets + 1)) + $urandom % 5000);
          if (!src_done) reset_event();
        end
      end
    join
    // Drain
    for (int i = 0; i < 200 && q.size() != 0; i++) @(negedge vif.dst_clk);
    check(q.size() == 0, $sformatf("%0d transfers never delivered", q.size()));
    $display("cdc: src %0d ps, dst %0d ps: %0d taken, %0d delivered, %0d lost to %0d resets",
             src_ps, dst_ps, n_taken, n_got, n_lost, n_resets);
    $display({"cdc: pulse %0d to %0d destination cycles after the handshake, ",
              "ready %0d to %0d source cycles after the pulse"}, lat_min, lat_max, ack_min,
               ack_max);
    check(n_got >= transfers / 2 && (resets == 0 || n_resets > 0), "too few transfers or resets");
  endtask
endclass : ita_cc_test_cdc
