// ita_ctl_axi_drv: AXI4-Lite master of the CTL test (ctrl_clk).
//
// write() raises AWVALID and WVALID after independent random delays (either may come first,
// or both together), holds each until its ready, then takes B with a random BREADY pattern;
// read() does the same for AR and R. A write and a read may be in flight at once (two
// threads). Signals change just after the falling edge; ready and valid are sampled there,
// before the rising edge. Every wait is bounded (a hang is reported, not waited on forever).
class ita_ctl_axi_drv;
  virtual ita_tb_ctl_axi_if vif;
  int unsigned max_delay = 4;  // channel valid delays, 0..max_delay cycles
  int unsigned bp_pct = 40;  // per cent of cycles with BREADY or RREADY low
  int unsigned timeout = 200000;  // ctrl cycles before a channel wait is a hang
  int unsigned errors = 0;
  longint b_time;  // time of the last B handshake
  longint r_time;  // time of the last R handshake
  longint ar_time;  // time of the last AR handshake

  // One write and one read at a time each (the master issues no second transaction on a
  // channel pair before the first completes).
  semaphore wr_lock;
  semaphore rd_lock;

  function new(virtual ita_tb_ctl_axi_if vif);
    this.vif = vif;
    wr_lock  = new(1);
    rd_lock  = new(1);
  endfunction

  // The falling edge, then 1 ps: a thread started in the time step of an edge must not take
  // that same edge as the next one.
  task automatic nedge();
    @(negedge vif.clk);
    #1;
  endtask

  task automatic idle();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    vif.awaddr  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.araddr  = '0;
  endtask

  // The master's own reset: every channel idle, transactions in flight abandoned.
  task automatic reset();
    idle();
    wr_lock = new(1);
    rd_lock = new(1);
  endtask

  function void hang(string what);
    errors++;
    $display("ERROR: ita_ctl_axi_drv: %s not answered within %0d cycles (at %0t)", what, timeout,
             $time);
  endfunction

  task automatic aw_phase(logic [15:0] addr);
    int unsigned n;
    repeat ($urandom % (max_delay + 1)) nedge();
    vif.awvalid = 1'b1;
    vif.awaddr = addr;
    n = 0;
    while (!vif.awready) begin
      nedge();
      if (++n > timeout) begin
        hang($sformatf("AW of %h", addr));
        break;
      end
    end
    nedge();
    vif.awvalid = 1'b0;
    vif.awaddr  = 16'($urandom);
  endtask

  task automatic w_phase(logic [31:0] data, logic [3:0] strb);
    int unsigned n;
    repeat ($urandom % (max_delay + 1)) nedge();
    vif.wvalid = 1'b1;
    vif.wdata = data;
    vif.wstrb = strb;
    n = 0;
    while (!vif.wready) begin
      nedge();
      if (++n > timeout) begin
        hang("W");
        break;
      end
    end
    nedge();
    vif.wvalid = 1'b0;
    vif.wdata  = $urandom;
    vif.wstrb  = 4'($urandom);
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                       output logic [1:0] resp);
    int unsigned n;
    wr_lock.get(1);
    nedge();  // align to the control clock (the caller may run on another clock)
    fork
      aw_phase(addr);
      w_phase(data, strb);
    join
    // B with random back-pressure
    n = 0;
    forever begin
      vif.bready = ($urandom % 100) >= bp_pct;
      if (vif.bvalid && vif.bready) break;
      nedge();
      if (++n > timeout) begin
        hang($sformatf("B of the write to %h", addr));
        break;
      end
    end
    resp = vif.bresp;
    @(posedge vif.clk);
    b_time = $time;
    nedge();
    vif.bready = 1'b0;
    wr_lock.put(1);
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned n;
    rd_lock.get(1);
    nedge();  // align to the control clock (the caller may run on another clock)
    repeat ($urandom % (max_delay + 1)) nedge();
    vif.arvalid = 1'b1;
    vif.araddr = addr;
    n = 0;
    while (!vif.arready) begin
      nedge();
      if (++n > timeout) begin
        hang($sformatf("AR of %h", addr));
        break;
      end
    end
    @(posedge vif.clk);
    ar_time = $time;
    nedge();
    vif.arvalid = 1'b0;
    vif.araddr = 16'($urandom);
    n = 0;
    forever begin
      vif.rready = ($urandom % 100) >= bp_pct;
      if (vif.rvalid && vif.rready) break;
      nedge();
      if (++n > timeout) begin
        hang($sformatf("R of the read of %h", addr));
        break;
      end
    end
    data = vif.rdata;
    resp = vif.rresp;
    @(posedge vif.clk);
    r_time = $time;
    nedge();
    vif.rready = 1'b0;
    rd_lock.put(1);
  endtask
endclass : ita_ctl_axi_drv
