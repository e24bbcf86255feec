// ita_axil_master: AXI4-Lite master of the testbench (ctrl_clk). One transaction at a time.
//
// A write raises AWVALID and WVALID after independent random delays (either may lead), so the
// slave sees the address before the data, the data before the address, or both together;
// BREADY and RREADY are raised after random delays (back-pressure on the responses). Every
// wait is bounded by timeout_cycles; running into it is an error (the slave must answer, with
// SLVERR at the latest after the table-access timeout).
class ita_axil_master;
  virtual ita_axil_if vif;
  int unsigned        delay_max;  // largest random delay of a channel, cycles
  int unsigned        timeout_cycles;
  int unsigned        errors;
  longint unsigned    writes;
  longint unsigned    reads;
  local semaphore     lock;

  function new(virtual ita_axil_if v);
    vif            = v;
    delay_max      = 3;
    timeout_cycles = 200000;
    errors         = 0;
    writes         = 0;
    reads          = 0;
    lock           = new(1);
  endfunction

  task reset_signals();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= 3'b000;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= 4'h0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= 3'b000;
    vif.rready  <= 1'b0;
  endtask

  local task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  local task timeout(string what);
    errors++;
    $error("axil_master: %s not answered in %0d cycles", what, timeout_cycles);
  endtask

  // Keeps every other caller off the bus (a test that resets the control domain holds it, so
  // that no transaction is in flight across the reset).
  task hold();
    lock.get();
  endtask

  function void unhold();
    lock.put();
  endfunction

  task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    lock.get();
    fork
      begin : aw
        int unsigned n;
        wait_cycles($urandom_range(delay_max));
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'b000;
        n = 0;
        do begin
          @(posedge vif.clk);
          n++;
        end while (!vif.awready && n < timeout_cycles);
        if (n >= timeout_cycles) timeout("AW");
        vif.awvalid <= 1'b0;
      end
      begin : w
        int unsigned n;
        wait_cycles($urandom_range(delay_max));
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= 4'hf;
        n = 0;
        do begin
          @(posedge vif.clk);
          n++;
        end while (!vif.wready && n < timeout_cycles);
        if (n >= timeout_cycles) timeout("W");
        vif.wvalid <= 1'b0;
      end
    join
    begin
      int unsigned n;
      wait_cycles($urandom_range(delay_max));
      vif.bready <= 1'b1;
      n = 0;
      do begin
        @(posedge vif.clk);
        n++;
      end while (!vif.bvalid && n < timeout_cycles);
      if (n >= timeout_cycles) timeout("B");
      resp = vif.bresp;
      vif.bready <= 1'b0;
    end
    writes++;
    lock.put();
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned n;
    lock.get();
    wait_cycles($urandom_range(delay_max));
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'b000;
    n = 0;
    do begin
      @(posedge vif.clk);
      n++;
    end while (!vif.arready && n < timeout_cycles);
    if (n >= timeout_cycles) timeout("AR");
    vif.arvalid <= 1'b0;
    wait_cycles($urandom_range(delay_max));
    vif.rready <= 1'b1;
    n = 0;
    do begin
      @(posedge vif.clk);
      n++;
    end while (!vif.rvalid && n < timeout_cycles);
    if (n >= timeout_cycles) timeout("R");
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    reads++;
    lock.put();
  endtask
endclass : ita_axil_master
