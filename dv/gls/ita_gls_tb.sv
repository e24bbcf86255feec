// ita_gls_tb: gate-level test of the synthesized Lab-min switch (make gls): reset from X,
// the init sweep, table programming through AXI4-Lite and bridged frames checked byte by byte.
//
// Clocks: core 625 MHz (1.6 ns), rx[p] and tx[p] 390.625 MHz (2.56 ns, each with its own
// phase), ctrl 200 MHz (5 ns). Every reset input is low from time 0 for RST_CTRL_CYCLES
// control cycles. Inputs are driven on the falling edge of their domain's clock.
// Checks, in order:
// 1. Control outputs known: from RST_CHECK core cycles after the resets are released to the end
//    of the run, every valid, ready, response, last and interrupt output is 0 or 1.
// 2. STATUS.INIT_DONE read as 1 through AXI4-Lite within INIT_POLLS reads; ID reads ITES.
// 3. Every output port of the block, data included, is 0 or 1 once the init sweep is done.
// 4. Tables written through the table-access window (registers chapter): port default VLAN 10,
//    VLAN 10 with members 0 to 3 untagged and flood group 0, group 0 of the replication-list
//    entries 0 to 3 (ports 0 to 3, untagged, ingress port excluded), one static MAC entry in
//    overflow CAM slot 0 (MAC_KNOWN, VLAN 10, to port 2). Every write must end with OKAY.
// 5. Frames (untagged, EtherType 0x88B5, no IP header): port 0 to MAC_KNOWN must leave on port
//    2 only; port 1 to an unknown unicast address is flooded to the VLAN's group and must leave
//    on ports 0, 2 and 3, not on 1. A bridged untagged frame sent untagged is not edited: each
//    egress frame must equal the ingress frame byte for byte. Nothing leaves on the trap port.
// Fails on any X or Z in a checked output, an error response, a frame that differs, is missing
// or is extra, and on the watchdog (MAX_CORE_CYCLES). Prints "gls: PASS" or "gls: FAIL".
`timescale 1ps / 1ps
module ita_gls_tb;
  localparam integer NP = 4;
  localparam integer CPU_PORT = 4;
  localparam integer CORE_HALF = 800;
  localparam integer PORT_HALF = 1280;
  localparam integer CTRL_HALF = 2500;
  localparam integer RST_CTRL_CYCLES = 4;
  localparam integer RST_CHECK = 16;
  localparam integer INIT_POLLS = 400;
  localparam integer MAX_CORE_CYCLES = 200000;
  localparam integer FRAME_WAIT = 2000;  // core cycles for the frames of one step to leave
  localparam integer EXTRA_WAIT = 300;  // core cycles after them in which no frame may follow
  localparam integer MAXB = 256;  // bytes per frame buffer
  localparam integer MAXF = 4;  // expected frames per port

  // Register map (registers chapter)
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_STATUS = 16'h0014;
  localparam [15:0] A_TA_CTRL = 16'h0100;
  localparam [15:0] A_TA_INDEX = 16'h0104;
  localparam [15:0] A_TA_WDATA0 = 16'h0110;
  // Table ids (interface package, registers chapter)
  localparam [7:0] TBL_EM_CAM = 8'h12;
  localparam [7:0] TBL_RSV_VLAN = 8'h30;
  localparam [7:0] TBL_RSV_PORT = 8'h31;
  localparam [7:0] TBL_RSV_GROUP = 8'h35;
  localparam [7:0] TBL_MCR_LIST = 8'h40;
  localparam [11:0] VID = 12'd10;
  localparam [47:0] MAC_KNOWN = 48'h02_00_00_00_02_00;
  localparam [47:0] MAC_UNKNOWN = 48'h02_99_00_00_00_00;
  localparam integer KNOWN_PORT = 2;
  localparam [9:0] KNOWN_IDX = 10'd2;

  // -------------------------------------------------------------------------------------------
  // Clocks and resets
  // -------------------------------------------------------------------------------------------
  reg core_clk = 1'b0;
  reg ctrl_clk = 1'b0;
  reg [NP-1:0] rx_clk = '0;
  reg [NP-1:0] tx_clk = '0;
  reg rst_n = 1'b0;
  integer core_cycles = 0;

  always #(CORE_HALF) core_clk = ~core_clk;
  always #(CTRL_HALF) ctrl_clk = ~ctrl_clk;
  genvar gp;
  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_clk
      initial begin
        #(100 + 170 * gp);
        forever #(PORT_HALF) rx_clk[gp] = ~rx_clk[gp];
      end
      initial begin
        #(230 + 190 * gp);
        forever #(PORT_HALF) tx_clk[gp] = ~tx_clk[gp];
      end
    end
  endgenerate
  always @(posedge core_clk) core_cycles <= core_cycles + 1;
  // Progress lines reach the log while the run goes on (output to a file is buffered).
  always @(posedge core_clk) if (core_cycles % 256 == 0) $fflush;

  // -------------------------------------------------------------------------------------------
  // The switch
  // -------------------------------------------------------------------------------------------
  reg  [   NP-1:0] rx_tvalid = '0;
  reg  [NP*64-1:0] rx_tdata = '0;
  reg  [ NP*8-1:0] rx_tkeep = '0;
  reg  [   NP-1:0] rx_tlast = '0;
  reg  [   NP-1:0] rx_tuser = '0;
  wire [   NP-1:0] tx_tvalid;
  wire [NP*64-1:0] tx_tdata;
  wire [ NP*8-1:0] tx_tkeep;
  wire [   NP-1:0] tx_tlast;
  wire [   NP-1:0] tx_tuser;
  wire             inj_tready;
  wire             trap_tvalid;
  wire [     63:0] trap_tdata;
  wire [      7:0] trap_tkeep;
  wire             trap_tlast;
  wire             trap_tuser;
  reg              awvalid = 1'b0;
  reg  [     15:0] awaddr = '0;
  reg              wvalid = 1'b0;
  reg  [     31:0] wdata = '0;
  reg              bready = 1'b0;
  reg              arvalid = 1'b0;
  reg  [     15:0] araddr = '0;
  reg              rready = 1'b0;
  wire             awready;
  wire             wready;
  wire             bvalid;
  wire [      1:0] bresp;
  wire             arready;
  wire             rvalid;
  wire [     31:0] rdata;
  wire [      1:0] rresp;
  wire             irq;

  ita_esw_lab dut (
      .i_core_clk   (core_clk),
      .i_core_rst_n (rst_n),
      .i_ctrl_clk   (ctrl_clk),
      .i_ctrl_rst_n (rst_n),
      .i_rx_clk     (rx_clk),
      .i_rx_rst_n   ({NP{rst_n}}),
      .i_tx_clk     (tx_clk),
      .i_tx_rst_n   ({NP{rst_n}}),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .i_rx_tkeep   (rx_tkeep),
      .i_rx_tlast   (rx_tlast),
      .i_rx_tuser   (rx_tuser),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  ({NP{1'b1}}),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tkeep   (tx_tkeep),
      .o_tx_tlast   (tx_tlast),
      .o_tx_tuser   (tx_tuser),
      .i_tx_pause   ({NP{1'b0}}),
      .i_inj_tvalid (1'b0),
      .o_inj_tready (inj_tready),
      .i_inj_tdata  (64'd0),
      .i_inj_tkeep  (8'd0),
      .i_inj_tlast  (1'b0),
      .o_trap_tvalid(trap_tvalid),
      .i_trap_tready(1'b1),
      .o_trap_tdata (trap_tdata),
      .o_trap_tkeep (trap_tkeep),
      .o_trap_tlast (trap_tlast),
      .o_trap_tuser (trap_tuser),
      .i_axi_awvalid(awvalid),
      .o_axi_awready(awready),
      .i_axi_awaddr (awaddr),
      .i_axi_awprot (3'd0),
      .i_axi_wvalid (wvalid),
      .o_axi_wready (wready),
      .i_axi_wdata  (wdata),
      .i_axi_wstrb  (4'hf),
      .o_axi_bvalid (bvalid),
      .i_axi_bready (bready),
      .o_axi_bresp  (bresp),
      .i_axi_arvalid(arvalid),
      .o_axi_arready(arready),
      .i_axi_araddr (araddr),
      .i_axi_arprot (3'd0),
      .o_axi_rvalid (rvalid),
      .i_axi_rready (rready),
      .o_axi_rdata  (rdata),
      .o_axi_rresp  (rresp),
      .o_irq        (irq)
  );

  // -------------------------------------------------------------------------------------------
  // Failures
  // -------------------------------------------------------------------------------------------
  integer errors = 0;
  task fail(input [8*96-1:0] msg);
    begin
      errors = errors + 1;
      $display("gls: ERROR at core cycle %0d: %0s", core_cycles, msg);
    end
  endtask

  always @(posedge core_clk) begin
    if (core_cycles >= MAX_CORE_CYCLES) begin
      $display("gls: ERROR: watchdog, %0d core cycles", core_cycles);
      $display("gls: FAIL");
      $finish;
    end
  end

  // Control outputs: valids, readies, responses, lasts, users, interrupt.
  wire [NP*3-1:0] ctl_tx = {tx_tvalid, tx_tlast, tx_tuser};
  wire [13:0] ctl_cpu = {
    inj_tready,
    trap_tvalid,
    trap_tlast,
    trap_tuser,
    awready,
    wready,
    bvalid,
    bresp,
    arready,
    rvalid,
    rresp,
    irq
  };
  wire [NP*72+72+32-1:0] data_out = {tx_tdata, tx_tkeep, trap_tdata, trap_tkeep, rdata};
  reg ctl_check = 1'b0;
  reg data_check = 1'b0;
  integer ctl_bad = 0;
  integer x_first = -1;
  integer x_last = -1;
  always @(negedge core_clk) begin
    if ((ctl_check && ((^ctl_tx) === 1'bx || (^ctl_cpu) === 1'bx)) ||
        (data_check && (^data_out) === 1'bx)) begin
      if (ctl_bad < 5) begin
        $display("gls: ERROR at core cycle %0d: output X or Z: tx %b cpu %b data %0s", core_cycles,
                 ctl_tx, ctl_cpu, ((^data_out) === 1'bx) ? "X" : "known");
        x_report();
      end
      if (x_first < 0) x_first = core_cycles;
      x_last  = core_cycles;
      ctl_bad = ctl_bad + 1;
    end
  end

  // Names the output ports that hold an X or Z bit now.
  task x_report;
    integer p;
    begin
      for (p = 0; p < NP; p = p + 1) begin
        if (tx_tvalid[p] === 1'bx || tx_tvalid[p] === 1'bz) $display("gls:   o_tx_tvalid[%0d]", p);
        if (tx_tlast[p] === 1'bx || tx_tlast[p] === 1'bz) $display("gls:   o_tx_tlast[%0d]", p);
        if (tx_tuser[p] === 1'bx || tx_tuser[p] === 1'bz) $display("gls:   o_tx_tuser[%0d]", p);
        if ((^tx_tdata[p*64+:64]) === 1'bx) $display("gls:   o_tx_tdata[%0d]", p);
        if ((^tx_tkeep[p*8+:8]) === 1'bx) $display("gls:   o_tx_tkeep[%0d]", p);
      end
      if ((^{trap_tvalid, trap_tlast, trap_tuser}) === 1'bx)
        $display("gls:   o_trap_tvalid/tlast/tuser %b%b%b", trap_tvalid, trap_tlast, trap_tuser);
      if ((^{trap_tdata, trap_tkeep}) === 1'bx) $display("gls:   o_trap_tdata/tkeep");
      if ((^{inj_tready, irq}) === 1'bx) $display("gls:   o_inj_tready/o_irq");
      if ((^{awready, wready, bvalid, bresp, arready, rvalid, rresp}) === 1'bx)
        $display("gls:   AXI4-Lite handshake or response");
      if ((^rdata) === 1'bx) $display("gls:   o_axi_rdata");
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // AXI4-Lite master (ctrl_clk, inputs driven on the falling edge)
  // -------------------------------------------------------------------------------------------
  task axi_write(input [15:0] addr, input [31:0] data, output [1:0] resp);
    reg aw_done;
    reg w_done;
    integer n;
    begin
      @(negedge ctrl_clk);
      awaddr = addr;
      awvalid = 1'b1;
      wdata = data;
      wvalid = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      n = 0;
      while (!(aw_done && w_done)) begin
        @(posedge ctrl_clk);
        if (awvalid && awready === 1'b1) aw_done = 1'b1;
        if (wvalid && wready === 1'b1) w_done = 1'b1;
        @(negedge ctrl_clk);
        if (aw_done) awvalid = 1'b0;
        if (w_done) wvalid = 1'b0;
        n = n + 1;
        if (n > 20000) begin
          fail("AXI write: no AWREADY/WREADY");
          aw_done = 1'b1;
          w_done  = 1'b1;
        end
      end
      bready = 1'b1;
      n = 0;
      @(posedge ctrl_clk);
      while (bvalid !== 1'b1 && n < 20000) begin
        @(posedge ctrl_clk);
        n = n + 1;
      end
      resp = bresp;
      if (n >= 20000) begin
        fail("AXI write: no BVALID");
        resp = 2'bxx;
      end
      @(negedge ctrl_clk);
      bready = 1'b0;
    end
  endtask

  task axi_read(input [15:0] addr, output [31:0] data, output [1:0] resp);
    integer n;
    begin
      @(negedge ctrl_clk);
      araddr = addr;
      arvalid = 1'b1;
      n = 0;
      @(posedge ctrl_clk);
      while (arready !== 1'b1 && n < 20000) begin
        @(posedge ctrl_clk);
        n = n + 1;
      end
      @(negedge ctrl_clk);
      arvalid = 1'b0;
      rready  = 1'b1;
      @(posedge ctrl_clk);
      while (rvalid !== 1'b1 && n < 20000) begin
        @(posedge ctrl_clk);
        n = n + 1;
      end
      data = rdata;
      resp = rresp;
      if (n >= 20000) begin
        fail("AXI read: no ARREADY/RVALID");
        resp = 2'bxx;
      end
      @(negedge ctrl_clk);
      rready = 1'b0;
    end
  endtask

  task reg_write(input [15:0] addr, input [31:0] data);
    reg [1:0] resp;
    begin
      axi_write(addr, data, resp);
      if (resp !== 2'b00) begin
        $display("gls: write 0x%04h = 0x%08h: BRESP %b", addr, data, resp);
        fail("register write not OKAY");
      end
    end
  endtask

  // Table-access write (registers chapter): TA_INDEX, TA_WDATA0..3, then TA_CTRL with WR;
  // the write of TA_CTRL completes when the access has ended, OKAY when the unit accepted it.
  task ta_write(input [7:0] tbl, input [19:0] index, input [127:0] d);
    begin
      reg_write(A_TA_INDEX, {12'd0, index});
      reg_write(A_TA_WDATA0, d[31:0]);
      reg_write(A_TA_WDATA0 + 16'd4, d[63:32]);
      reg_write(A_TA_WDATA0 + 16'd8, d[95:64]);
      reg_write(A_TA_WDATA0 + 16'd12, d[127:96]);
      reg_write(A_TA_CTRL, {22'd0, 1'b0, 1'b1, tbl});
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // MAC receive drivers (one per port, rx_clk[p]) and transmit monitors (tx_clk[p])
  // -------------------------------------------------------------------------------------------
  reg     [7:0] in_mem          [     0:NP*MAXB-1];
  integer       in_len          [          0:NP-1];
  reg           send_req        [          0:NP-1];
  reg           send_busy       [          0:NP-1];
  // Expected egress frames per port, in order, and what was received
  reg     [7:0] exp_mem         [0:NP*MAXF*MAXB-1];
  integer       exp_len         [     0:NP*MAXF-1];
  integer       exp_n           [          0:NP-1];
  integer       got_n           [          0:NP-1];
  integer       trap_frames = 0;

  generate
    for (gp = 0; gp < NP; gp = gp + 1) begin : g_mac
      integer pos;
      integer k;
      integer rx_b;
      reg [7:0] rx_frame[0:MAXB-1];
      initial begin
        send_req[gp] = 1'b0;
        send_busy[gp] = 1'b0;
        exp_n[gp] = 0;
        got_n[gp] = 0;
        pos = 0;
        rx_b = 0;
      end
      always @(negedge rx_clk[gp]) begin
        if (send_req[gp] && !send_busy[gp]) begin
          send_busy[gp] = 1'b1;
          pos = 0;
        end
        if (send_busy[gp]) begin
          rx_tvalid[gp] <= 1'b1;
          for (k = 0; k < 8; k = k + 1) begin
            rx_tdata[gp*64+8*k+:8] <= (pos + k < in_len[gp]) ? in_mem[gp*MAXB+pos+k] : 8'h00;
            rx_tkeep[gp*8+k] <= (pos + k < in_len[gp]);
          end
          rx_tlast[gp] <= (pos + 8 >= in_len[gp]);
          pos = pos + 8;
          if (pos >= in_len[gp]) begin
            send_busy[gp] = 1'b0;
            send_req[gp]  = 1'b0;
          end
        end else begin
          rx_tvalid[gp] <= 1'b0;
          rx_tlast[gp] <= 1'b0;
          rx_tkeep[gp*8+:8] <= 8'h00;
        end
      end
      always @(posedge tx_clk[gp]) begin
        if (data_check && tx_tvalid[gp] === 1'b1) begin
          for (k = 0; k < 8; k = k + 1) begin
            if (tx_tkeep[gp*8+k] === 1'b1) begin
              if (rx_b < MAXB) rx_frame[rx_b] = tx_tdata[gp*64+8*k+:8];
              rx_b = rx_b + 1;
            end
          end
          if (tx_tlast[gp] === 1'b1) begin
            frame_check(gp, rx_b, tx_tuser[gp]);
            rx_b = 0;
          end
        end
      end
      // Compares the frame just received on this port with the next one expected there.
      task frame_check(input integer p, input integer len, input tuser);
        integer i;
        integer e;
        integer bad;
        begin
          bad = 0;
          if (got_n[p] >= exp_n[p]) begin
            $display("gls: port %0d: frame of %0d bytes not expected", p, len);
            fail("unexpected egress frame");
          end else begin
            e = p * MAXF + got_n[p];
            if (len != exp_len[e]) begin
              $display("gls: port %0d frame %0d: %0d bytes, expected %0d", p, got_n[p], len,
                       exp_len[e]);
              bad = 1;
            end
            for (i = 0; i < len && i < exp_len[e] && i < MAXB; i = i + 1) begin
              if (rx_frame[i] !== exp_mem[e*MAXB+i]) begin
                if (bad < 4)
                  $display(
                      "gls: port %0d frame %0d byte %0d: %02h, expected %02h",
                      p,
                      got_n[p],
                      i,
                      rx_frame[i],
                      exp_mem[e*MAXB+i]
                  );
                bad = bad + 1;
              end
            end
            if (tuser !== 1'b0) begin
              $display("gls: port %0d frame %0d: tuser %b (abort)", p, got_n[p], tuser);
              bad = bad + 1;
            end
            if (bad) fail("egress frame differs from the expected frame");
            else $display("gls: port %0d frame %0d: %0d bytes as expected", p, got_n[p], len);
          end
          got_n[p] = got_n[p] + 1;
        end
      endtask
    end
  endgenerate

  always @(posedge ctrl_clk) begin
    if (data_check && trap_tvalid === 1'b1 && trap_tlast === 1'b1) trap_frames = trap_frames + 1;
  end

  // -------------------------------------------------------------------------------------------
  // Frames
  // -------------------------------------------------------------------------------------------
  // Untagged frame of len bytes: DA, SA, EtherType 0x88B5 (local experimental, no further
  // header), payload bytes seq + i.
  task make_frame(input integer p, input [47:0] da, input [47:0] sa, input integer len,
                  input [7:0] seq);
    integer i;
    begin
      for (i = 0; i < 6; i = i + 1) begin
        in_mem[p*MAXB+i]   = da[47-8*i-:8];
        in_mem[p*MAXB+6+i] = sa[47-8*i-:8];
      end
      in_mem[p*MAXB+12] = 8'h88;
      in_mem[p*MAXB+13] = 8'hB5;
      for (i = 14; i < len; i = i + 1) in_mem[p*MAXB+i] = seq + i[7:0];
      in_len[p] = len;
    end
  endtask

  // The frame of input port src, unchanged, expected next on port dst.
  task expect_on(input integer dst, input integer src);
    integer i;
    integer e;
    begin
      e = dst * MAXF + exp_n[dst];
      for (i = 0; i < in_len[src]; i = i + 1) exp_mem[e*MAXB+i] = in_mem[src*MAXB+i];
      exp_len[e] = in_len[src];
      exp_n[dst] = exp_n[dst] + 1;
    end
  endtask

  // Sends the frame of port p, then waits until every expected frame has left (at most
  // FRAME_WAIT core cycles) and EXTRA_WAIT cycles more for frames that must not follow.
  task send_and_wait(input integer p);
    integer n;
    integer q;
    reg all_in;
    begin
      send_req[p] = 1'b1;
      n = 0;
      while (send_req[p] && n < 100000) begin
        @(posedge core_clk);
        n = n + 1;
      end
      all_in = 1'b0;
      for (n = 0; n < FRAME_WAIT && !all_in; n = n + 1) begin
        @(posedge core_clk);
        all_in = 1'b1;
        for (q = 0; q < NP; q = q + 1) if (got_n[q] < exp_n[q]) all_in = 1'b0;
      end
      repeat (EXTRA_WAIT) @(posedge core_clk);
    end
  endtask

  task check_counts(input [8*32-1:0] step);
    integer p;
    begin
      for (p = 0; p < NP; p = p + 1) begin
        if (got_n[p] != exp_n[p]) begin
          $display("gls: %0s: port %0d: %0d frames received, %0d expected", step, p, got_n[p],
                   exp_n[p]);
          fail("egress frame count");
        end
      end
      if (trap_frames != 0) fail("frame on the trap port");
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // The test
  // -------------------------------------------------------------------------------------------
  integer        t0;
  integer        i;
  reg     [31:0] rd;
  reg     [ 1:0] rr;
  reg            done;
  integer        wall0;
  initial begin
    rst_n = 1'b0;
    repeat (RST_CTRL_CYCLES) @(posedge ctrl_clk);
    @(negedge ctrl_clk);
    rst_n = 1'b1;
    $display("gls: resets released at core cycle %0d", core_cycles);
    repeat (RST_CHECK) @(posedge core_clk);
    ctl_check = 1'b1;
    $display("gls: control outputs checked from core cycle %0d", core_cycles);

    // 2. Init sweep
    done = 1'b0;
    for (i = 0; i < INIT_POLLS && !done; i = i + 1) begin
      axi_read(A_STATUS, rd, rr);
      if (rr === 2'b00 && rd[0] === 1'b1) done = 1'b1;
    end
    if (!done) fail("STATUS.INIT_DONE not read as 1");
    $display("gls: init done read at core cycle %0d (%0d reads)", core_cycles, i);
    axi_read(A_ID, rd, rr);
    if (rr !== 2'b00 || rd !== 32'h4954_4553) begin
      $display("gls: ID 0x%08h RRESP %b", rd, rr);
      fail("ID register");
    end

    // 3. Every output known
    @(posedge core_clk);
    data_check = 1'b1;
    if ((^ctl_tx) === 1'bx || (^ctl_cpu) === 1'bx || (^data_out) === 1'bx) begin
      x_report();
      fail("an output is X or Z after the init sweep");
    end else $display("gls: every output port is 0 or 1 at core cycle %0d", core_cycles);

    // 4. Tables
    t0 = core_cycles;
    for (i = 0; i < NP; i = i + 1) ta_write(TBL_RSV_PORT, i, {116'd0, VID});
    // VLAN: member 8:0, untagged 17:9, flood group 27:18, learning 28, routing 29, valid 30
    ta_write(TBL_RSV_VLAN, VID, {97'd0, 1'b1, 1'b0, 1'b0, 10'd0, 9'h00F, 9'h00F});
    // Group: rep_base 11:0, rep_len 24:12, excl_src 25
    ta_write(TBL_RSV_GROUP, 0, {102'd0, 1'b1, 13'd4, 12'd0});
    // Replication list: port 3:0, untagged 4, VID 16:5
    for (i = 0; i < NP; i = i + 1) ta_write(TBL_MCR_LIST, i, {111'd0, VID, 1'b1, i[3:0]});
    // MAC entry: dest.index 9:0, dest.kind 11:10 (0 port), mac 59:12, vid 71:60, copy_cpu 72,
    // mirror 73, static 74, valid 75
    ta_write(TBL_EM_CAM, 0, {52'd0, 1'b1, 1'b1, 1'b0, 1'b0, VID, MAC_KNOWN, 2'd0, KNOWN_IDX});
    $display("gls: tables written in %0d core cycles", core_cycles - t0);

    // 5. Frames
    make_frame(0, MAC_KNOWN, 48'h02_00_00_00_00_01, 64, 8'h10);
    expect_on(KNOWN_PORT, 0);
    send_and_wait(0);
    check_counts("known unicast");
    make_frame(1, MAC_UNKNOWN, 48'h02_00_00_00_01_01, 72, 8'h40);
    expect_on(0, 1);
    expect_on(2, 1);
    expect_on(3, 1);
    send_and_wait(1);
    check_counts("unknown unicast flood");

    if (ctl_bad != 0) begin
      $display("gls: outputs with X or Z on %0d core cycles, first %0d, last %0d", ctl_bad,
               x_first, x_last);
      fail("outputs with X or Z (above)");
    end
    $display("gls: %0d core cycles", core_cycles);
    if (errors == 0) $display("gls: PASS");
    else $display("gls: FAIL (%0d errors)", errors);
    $finish;
  end
endmodule
