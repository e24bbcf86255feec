// ita_inj_drv: CPU model on the inject stream (ctrl_clk). Each frame is sent with its
// 16-byte inject header in front (ita_pkg: byte 0 mode, byte 1 flags with bit 0 trace, byte 2
// port, byte 3 queue, bytes 4-5 trace id most significant byte first, bytes 6-15 zero);
// tvalid may drop between beats (valid_pct), every beat is held until tready (sampled at
// the falling edge before the rising edge that takes it). A frame sent
// with short_hdr ends on the header's first beat (8 bytes in all).
class ita_inj_drv;
  virtual ita_tb_ing_inj_if vif;
  int unsigned              valid_pct                                               = 100;
  int unsigned              n_sent                                                  = 0;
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

  // Send the header bytes and then the frame bytes as one stream frame.
  task send(byte unsigned hdr[16], ita_frame f, bit short_hdr = 0);
    byte unsigned all[$];
    int unsigned  n;
    foreach (hdr[i]) all.push_back(hdr[i]);
    if (short_hdr) all = all[0:7];
    else all = {all, f.data};
    n = all.size();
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
      while ($urandom_range(
          0, 99
      ) >= valid_pct) begin
        idle();
        @(posedge vif.clk);
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= d;
      vif.tkeep  <= k;
      vif.tlast  <= (b + 8 >= n);
      // the beat moves at the rising edge after a falling edge that sees tready
      forever begin
        @(negedge vif.clk);
        if (vif.tready === 1'b1) break;
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
    end
    idle();
    if (vcore != null) f.t_last = longint'(vcore.cyc);
    n_sent++;
  endtask
endclass : ita_inj_drv
