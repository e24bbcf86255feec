// ita_cpu_agent: the CPU port pair (ctrl_clk): an inject driver that sends each frame behind
// its 16-byte inject header on the inject AXI4-Stream (with tready), and a trap monitor that
// takes the trap stream with random tready and puts every frame (trap header included) into
// out.
//
// The inject header is ita_frame::inject_header() (inj_hdr_override for a frame with
// inj_hdr_raw set: invalid headers); a frame with inj_cut set ends after that many bytes of
// header and data (ita_frame::inj_stream_len()), so a frame can end inside its header. A reset
// of the control domain or of the core domain (both reset the inject port) while a frame is
// being injected ends that frame: tvalid falls, the rest of the frame is not sent (the inject
// port takes the first beat after its reset as a frame's start), and the next frame starts
// after the reset; such frames are counted in inj_aborted. A frame taken from the mailbox
// while either reset is asserted is not driven: it goes to skipped, from which the test takes
// it back.
class ita_cpu_agent;
  virtual ita_axis_if    inj_vif;
  virtual ita_axis_if    trap_vif;
  virtual ita_clk_rst_if crif;
  int unsigned           cpu_port;
  mailbox #(ita_frame)   mbx;
  mailbox #(ita_frame)   out;
  int unsigned           inj_valid_pct;  // percent of beats offered without a gap
  int unsigned           trap_ready_pct;
  int unsigned           errors;
  longint unsigned       injected;
  longint unsigned       trapped;
  longint unsigned       inj_aborted;
  ita_frame              skipped                                                  [$];
  bit                    busy;
  local longint unsigned rst_seen;  // control-clock edges seen with the reset low

  function new(int unsigned cpu, virtual ita_axis_if inj, virtual ita_axis_if trp,
               virtual ita_clk_rst_if cr);
    cpu_port       = cpu;
    inj_vif        = inj;
    trap_vif       = trp;
    crif           = cr;
    mbx            = new();
    out            = new();
    inj_valid_pct  = 80;
    trap_ready_pct = 70;
    errors         = 0;
    injected       = 0;
    trapped        = 0;
    inj_aborted    = 0;
    busy           = 1'b0;
    rst_seen       = 0;
  endfunction

  task run();
    inj_vif.tvalid  <= 1'b0;
    inj_vif.tlast   <= 1'b0;
    inj_vif.tkeep   <= 8'h00;
    inj_vif.tdata   <= 64'h0;
    inj_vif.tuser   <= 1'b0;
    trap_vif.tready <= 1'b0;
    fork
      drive();
      collect();
      forever begin
        @(posedge inj_vif.clk);
        if (!inj_vif.rst_n || !crif.core_rst_n) rst_seen++;
      end
    join
  endtask

  local task drive();
    forever begin
      ita_frame f;
      byte unsigned h[16];
      byte unsigned all[$];
      int unsigned nbeats;
      longint unsigned rst0;
      bit cut;
      if (!mbx.try_get(f)) begin
        busy = 1'b0;
        @(posedge inj_vif.clk);
        continue;
      end
      if (!inj_vif.rst_n || !crif.core_rst_n) begin
        skipped.push_back(f);
        continue;
      end
      busy = 1'b1;
      f.inject_header(h);
      all.delete();
      foreach (h[i]) all.push_back(h[i]);
      foreach (f.data[i]) all.push_back(f.data[i]);
      // A frame cut short (inj_cut) ends after that many bytes, inside its header or data.
      while (all.size() > f.inj_stream_len()) void'(all.pop_back());
      nbeats = (all.size() + 7) / 8;
      rst0 = rst_seen;
      cut = 1'b0;
      for (int unsigned b = 0; b < nbeats && !cut; b++) begin
        bit [63:0] d;
        bit [ 7:0] k;
        d = '0;
        k = '0;
        for (int unsigned i = 0; i < 8; i++) begin
          if (8 * b + i < all.size()) begin
            d[8*i+:8] = all[8*b+i];
            k[i] = 1'b1;
          end
        end
        while ($urandom_range(
            99
        ) >= inj_valid_pct) begin
          inj_vif.tvalid <= 1'b0;
          @(posedge inj_vif.clk);
        end
        // A reset in a gap before this beat ends the frame too.
        if ((rst_seen != rst0) || !inj_vif.rst_n || !crif.core_rst_n) begin
          cut = 1'b1;
          break;
        end
        if (b == 0) f.t_first = crif.core_cycle;
        inj_vif.tvalid <= 1'b1;
        inj_vif.tdata  <= d;
        inj_vif.tkeep  <= k;
        inj_vif.tlast  <= (b == nbeats - 1);
        do begin
          @(posedge inj_vif.clk);
          cut = (rst_seen != rst0) || !inj_vif.rst_n || !crif.core_rst_n;
        end while (!inj_vif.tready && !cut);
      end
      inj_vif.tvalid <= 1'b0;
      inj_vif.tlast  <= 1'b0;
      f.t_last = crif.core_cycle;
      if (cut) begin
        inj_aborted++;
        busy = 1'b0;
        while (!inj_vif.rst_n || !crif.core_rst_n) @(posedge inj_vif.clk);
      end else begin
        injected++;
      end
    end
  endtask

  local task collect();
    byte unsigned cur[$];
    longint unsigned t0;
    forever begin
      @(posedge trap_vif.clk);
      if (!trap_vif.rst_n) begin
        cur.delete();
      end else if (trap_vif.tvalid && trap_vif.tready) begin
        if (cur.size() == 0) t0 = crif.core_cycle;
        if (!trap_vif.tlast && trap_vif.tkeep != 8'hff) begin
          errors++;
          $error("cpu_agent: trap tkeep %02x on a beat that is not the last", trap_vif.tkeep);
        end
        for (int i = 0; i < 8; i++) if (trap_vif.tkeep[i]) cur.push_back(trap_vif.tdata[8*i+:8]);
        if (trap_vif.tlast) begin
          ita_frame f;
          f          = new();
          f.data     = cur;
          f.dst_port = cpu_port;
          f.aborted  = trap_vif.tuser;
          f.t_first  = t0;
          f.t_last   = crif.core_cycle;
          cur.delete();
          trapped++;
          void'(out.try_put(f));
        end
      end
      trap_vif.tready <= $urandom_range(99) < trap_ready_pct;
    end
  endtask
endclass : ita_cpu_agent
