// ita_mac_driver: drives frames into one ingress MAC port (rx_clk), 64 bits per beat.
//
// Spacing modes: GAP_ZERO holds tvalid high from frame to frame (the next frame starts on the
// beat after tlast when one is queued); GAP_25G leaves the 25GbE inter-frame spacing of 20
// byte times (12 bytes gap + 8 bytes preamble) at 8 bytes per beat, carried as a byte-time
// remainder from frame to frame so the average is exact; GAP_RANDOM leaves 0..idle_max idle
// beats between frames and, with mid_gap_pct, idle beats inside a frame (tvalid low; legal
// AXI4-Stream, a receive MAC has no tready). A frame's mac_err sets tuser on its last beat.
// start_hold: while set, the driver presents the first beat of its next frame and holds it
// there; the frame goes on from the first clock edge after start_hold is cleared, which
// samples that first beat (a test releases the resets and clears it at once, so that a frame
// starts in the first receive cycle after the release).
class ita_mac_driver;
  typedef enum int unsigned {
    GAP_ZERO   = 0,
    GAP_25G    = 1,
    GAP_RANDOM = 2
  } gap_e;
  localparam int unsigned IFG_BYTES = 20;

  virtual ita_mac_rx_if  vif;
  virtual ita_clk_rst_if crif;
  int unsigned           port;
  mailbox #(ita_frame)   mbx;
  gap_e                  gap_mode;
  int unsigned           idle_max;
  int unsigned           mid_gap_pct;
  longint unsigned       frames_sent;
  longint unsigned       beats_sent;
  bit                    busy;  // a frame is being driven or is queued
  bit                    start_hold;
  local int unsigned     ifg_rem;  // byte times owed to the 25GbE spacing

  function new(int unsigned p, virtual ita_mac_rx_if v, virtual ita_clk_rst_if cr);
    port        = p;
    vif         = v;
    crif        = cr;
    mbx         = new();
    gap_mode    = GAP_RANDOM;
    idle_max    = 8;
    mid_gap_pct = 0;
    frames_sent = 0;
    beats_sent  = 0;
    busy        = 1'b0;
    start_hold  = 1'b0;
    ifg_rem     = 0;
  endfunction

  function void idle_now();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.tkeep  <= 8'h00;
    vif.tdata  <= 64'h0;
  endfunction

  task idle_beats(int unsigned n);
    repeat (n) begin
      @(posedge vif.clk);
      idle_now();
    end
  endtask

  task drive_frame(ita_frame f);
    int unsigned n;
    int unsigned nbeats;
    n = f.data.size();
    nbeats = (n + 7) / 8;
    for (int unsigned b = 0; b < nbeats; b++) begin
      bit [63:0] d;
      bit [ 7:0] k;
      if (gap_mode == GAP_RANDOM && b > 0 && mid_gap_pct > 0 && $urandom_range(99) < mid_gap_pct)
        idle_beats(1 + $urandom_range(2));
      d = '0;
      k = '0;
      for (int unsigned i = 0; i < 8; i++) begin
        if (8 * b + i < n) begin
          d[8*i+:8] = f.data[8*b+i];
          k[i] = 1'b1;
        end
      end
      @(posedge vif.clk);
      if (b == 0) f.t_first = crif.core_cycle;
      vif.tvalid <= 1'b1;
      vif.tdata  <= d;
      vif.tkeep  <= k;
      vif.tlast  <= (b == nbeats - 1);
      vif.tuser  <= (b == nbeats - 1) && f.mac_err;
      beats_sent++;
      if (b == 0 && start_hold) wait (!start_hold);
    end
    f.t_last = crif.core_cycle;
    frames_sent++;
  endtask

  // Idle beats after a frame of n bytes in GAP_25G mode.
  function int unsigned ifg_beats(int unsigned n);
    int unsigned owed;
    int unsigned idle;
    owed    = ifg_rem + n + IFG_BYTES - 8 * ((n + 7) / 8);
    idle    = owed / 8;
    ifg_rem = owed - 8 * idle;
    return idle;
  endfunction

  task run();
    idle_now();
    forever begin
      ita_frame f;
      if (mbx.try_get(f)) begin
        busy = 1'b1;
        drive_frame(f);
        case (gap_mode)
          GAP_ZERO: ;
          GAP_25G:  idle_beats(ifg_beats(f.data.size()));
          default:  idle_beats($urandom_range(idle_max));
        endcase
      end else begin
        busy = 1'b0;
        idle_beats(1);
      end
    end
  endtask

  function bit idle();
    return !busy && mbx.num() == 0;
  endfunction
endclass : ita_mac_driver
