// ita_mac_monitor: the egress MAC model of one port (tx_clk). It drives tready (ready_pct
// percent of the beats, or always) and the pause level, collects the frames the switch sends
// and puts each into out, with its cycle stamps and the abort flag (tuser on the last beat).
//
// Checks: tkeep is all ones on every beat but the last and contiguous from bit 0 on the last;
// once pause has been high for pause_settle tx cycles, no new frame starts until it falls
// (pause acts at frame boundaries; pause_settle covers the synchronizer and the frames
// already past the scheduler). Pause episodes are random: short ones (1..pause_short_max
// cycles) and, with pause_long_pct, long ones of pause_long cycles that exercise the check.
// pause_hold holds pause high for as long as it is set (a test's congestion phase).
class ita_mac_monitor;
  virtual ita_mac_tx_if  vif;
  virtual ita_clk_rst_if crif;
  int unsigned           port;
  mailbox #(ita_frame)   out;
  int unsigned           ready_pct;
  bit                    pause_en;
  bit                    pause_hold;  // pause held high while set
  int unsigned           pause_gap_max;  // cycles between pause episodes, at most
  int unsigned           pause_short_max;
  int unsigned           pause_long_pct;
  int unsigned           pause_long;
  int unsigned           pause_settle;
  int unsigned           errors;
  longint unsigned       frames;
  longint unsigned       beats;
  longint unsigned       idle_with_pending;  // cycles without tvalid (for information)
  local byte unsigned    cur                                                           [$];
  local bit              in_frame;
  local longint unsigned t_first;
  local int unsigned     pause_age;  // tx cycles pause has been high

  function new(int unsigned p, virtual ita_mac_tx_if v, virtual ita_clk_rst_if cr);
    port            = p;
    vif             = v;
    crif            = cr;
    out             = new();
    ready_pct       = 100;
    pause_en        = 1'b0;
    pause_hold      = 1'b0;
    pause_gap_max   = 4000;
    pause_short_max = 200;
    pause_long_pct  = 0;
    pause_long      = 3000;
    pause_settle    = 1024;
    errors          = 0;
    frames          = 0;
    beats           = 0;
    in_frame        = 1'b0;
    pause_age       = 0;
  endfunction

  task run();
    vif.tready <= 1'b0;
    vif.pause  <= 1'b0;
    fork
      collect();
      drive_pause();
    join
  endtask

  local task drive_pause();
    forever begin
      int unsigned len;
      if (pause_hold || !pause_en) begin
        @(posedge vif.clk);
        vif.pause <= pause_hold;
        continue;
      end
      repeat (1 + $urandom_range(pause_gap_max)) @(posedge vif.clk);
      if ($urandom_range(99) < pause_long_pct) len = pause_long;
      else len = 1 + $urandom_range(pause_short_max);
      vif.pause <= 1'b1;
      repeat (len) @(posedge vif.clk);
      vif.pause <= 1'b0;
    end
  endtask

  local task collect();
    forever begin
      @(posedge vif.clk);
      // Values sampled at this edge (the switch's outputs and this monitor's last drive)
      if (vif.pause) pause_age++;
      else pause_age = 0;
      if (!vif.rst_n) begin
        in_frame = 1'b0;
        cur.delete();
      end else if (vif.tvalid && vif.tready) begin
        beats++;
        if (!in_frame) begin
          in_frame = 1'b1;
          t_first  = crif.core_cycle;
          if (pause_age > pause_settle) begin
            errors++;
            $error("mac_monitor port %0d: frame started after pause was high for %0d cycles", port,
                   pause_age);
          end
        end
        if (!vif.tlast && vif.tkeep != 8'hff) begin
          errors++;
          $error("mac_monitor port %0d: tkeep %02x on a beat that is not the last", port,
                 vif.tkeep);
        end
        if (vif.tlast && (vif.tkeep == 8'h00 || ((vif.tkeep + 8'h01) & vif.tkeep) != 8'h00)) begin
          errors++;
          $error("mac_monitor port %0d: last beat tkeep %02x not contiguous from bit 0", port,
                 vif.tkeep);
        end
        for (int i = 0; i < 8; i++) if (vif.tkeep[i]) cur.push_back(vif.tdata[8*i+:8]);
        if (vif.tlast) begin
          ita_frame f;
          f          = new();
          f.data     = cur;
          f.dst_port = port;
          f.aborted  = vif.tuser;
          f.t_first  = t_first;
          f.t_last   = crif.core_cycle;
          cur.delete();
          in_frame = 1'b0;
          frames++;
          void'(out.try_put(f));
        end
      end
      vif.tready <= (ready_pct >= 100) || ($urandom_range(99) < ready_pct);
    end
  endtask
endclass : ita_mac_monitor
