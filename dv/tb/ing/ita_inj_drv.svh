// ita_inj_drv: CPU model on the inject stream (ctrl_clk). Each frame is sent with its
// 16-byte inject header in front (ita_pkg: byte 0 mode, byte 1 flags with bit 0 trace, byte 2
// port, byte 3 queue, bytes 4-5 trace id most significant byte first, bytes 6-15 zero);
// tvalid may drop between beats (valid_pct), every beat is held until tready (sampled at
// the falling edge before the rising edge that takes it). A frame sent
// with short_hdr ends on the header's first beat (8 bytes in all).
// Reset: the CPU side shares the control clock's reset domain. While that reset is low, or
// while pause is set (a core reset: the bench's CPU gives up its frame rather than let the
// inject port take the rest of it as a frame, a limitation the aggregator chapter states),
// the frame being sent is cut (no last beat; the beat waiting for tready is withdrawn) and the
// driver idles; it goes on two cycles after the reset is released and pause is clear.
class ita_inj_drv;
  virtual ita_tb_ing_inj_if vif;
  int unsigned              valid_pct                                               = 100;
  int unsigned              n_sent                                                  = 0;
  int unsigned              n_cut                                                   = 0;
  bit                       pause                                                   = 0;
  bit                       cut;  // the last frame sent was cut by a reset
  virtual ita_core_bus_if   vcore;  // core cycle count, for t_last of a frame sent

  function new(virtual ita_tb_ing_inj_if vif);
    this.vif = vif;
  endfunction

  task idle();
    vif.tvalid <= 1'b0;
    vif.tdata  <= {$urandom, $urandom};
    vif.tkeep  <= 8'($urandom);
    vif.tlast  <= 1'($urandom);
  endtask

  static function void header(output byte unsigned h[16], input int unsigned mode, input bit trace,
                              input int unsigned port, input int unsigned queue,
                              input int unsigned trace_id);
    foreach (h[i]) h[i] = 8'h00;
    h[0] = 8'(mode);
    h[1] = {7'd0, trace};
    h[2] = 8'(port);
    h[3] = 8'(queue);
    h[4] = 8'(trace_id >> 8);
    h[5] = 8'(trace_id);
  endfunction

  local time t_edge = 0;  // time of the last rising edge the driver waited for

  // The next rising edge of the control clock.
  task clk_edge();
    @(posedge vif.clk);
    t_edge = $time;
  endtask

  function bit stopped();
    return pause || vif.rst_n !== 1'b1;
  endfunction

  // Send the header bytes and then the frame bytes as one stream frame (cut on a reset).
  task send(byte unsigned hdr[16], ita_frame f, bit short_hdr = 0);
    byte unsigned all[$];
    int unsigned  n;
    foreach (hdr[i]) all.push_back(hdr[i]);
    if (short_hdr) all = all[0:7];
    else all = {all, f.data};
    n   = all.size();
    cut = 0;
    for (int unsigned b = 0; b < n; b += 8) begin
      logic [63:0] d;
      logic [ 7:0] k;
      d = '0;
      k = '0;
      for (int unsigned i = 0; i < 8; i++) begin
        if (b + i < n) begin
          d[8*i+:8] = all[b+i];
          k[i] = 1'b1;
        end
      end
      // a beat is put on the bus right after a rising edge (the caller may come from another
      // clock's edge; a beat changed between edges could be taken twice)
      if ($time != t_edge) clk_edge();
      while ($urandom_range(
          0, 99
      ) >= valid_pct && !stopped()) begin
        idle();
        clk_edge();
      end
      if (stopped()) begin
        cut = 1;
        break;
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= d;
      vif.tkeep  <= k;
      vif.tlast  <= (b + 8 >= n);
      // the beat moves at the rising edge after a falling edge that sees tready (out of reset)
      forever begin
        @(negedge vif.clk);
        if (stopped()) begin
          cut = 1;
          break;
        end
        if (vif.tready === 1'b1) break;
        clk_edge();
      end
      if (cut) break;
      clk_edge();
    end
    if (cut) begin
      idle();
      n_cut++;
      while (stopped()) clk_edge();
      repeat (2) clk_edge();
      return;
    end
    idle();
    if (vcore != null) f.t_last = longint'(vcore.cyc);
    n_sent++;
  endtask
endclass : ita_inj_drv
