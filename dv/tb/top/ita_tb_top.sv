// ita_tb_top: top-level testbench of Itasca-ESW: the switch (CFG = `ITA_CFG), its clocks,
// the interfaces of the environment, the probes, the watchdog and the test selection.
//
// Clocks: core 625 MHz (1.6 ns), rx[p] and tx[p] 390.625 MHz (2.56 ns) each with its own
// phase, ctrl 200 MHz (5 ns). Resets are driven by the test through ita_clk_rst_if; they
// fall at 1 ps and stay low until the test releases them.
// Plusargs: +test=NAME (random_unicast, reset_traffic, buffer_exhaust, line_rate, parser_burst,
// idle_latency, model_parse, table_writes, interrupts, reset_domains),
// +max_cycles=N core cycles before the watchdog fails the run (default 3,000,000).
`timescale 1ps / 1ps
module ita_tb_top;
  import ita_model_pkg::*;
  import ita_env_pkg::*;
  import ita_top_tests_pkg::*;

  localparam ita_cfg_pkg::cfg_t CFG = `ITA_CFG;
  localparam int unsigned NP = CFG.NPORTS;
  localparam time CORE_HALF = 800;
  localparam time PORT_HALF = 1280;
  localparam time CTRL_HALF = 2500;

  // -------------------------------------------------------------------------------------------
  // Clocks
  // -------------------------------------------------------------------------------------------
  logic          core_clk;
  logic          ctrl_clk;
  logic [NP-1:0] rx_clk;
  logic [NP-1:0] tx_clk;

  // The core clock stops at its low phase while the test holds it (crif.core_hold).
  initial begin
    core_clk = 1'b0;
    forever begin
      #(CORE_HALF);
      if (core_clk || !crif.core_hold) core_clk = ~core_clk;
    end
  end

  initial begin
    ctrl_clk = 1'b0;
    #(1100);
    forever #(CTRL_HALF) ctrl_clk = ~ctrl_clk;
  end

  for (genvar p = 0; p < NP; p++) begin : g_clk
    initial begin
      rx_clk[p] = 1'b0;
      #(137 + 311 * p);
      forever #(PORT_HALF) rx_clk[p] = ~rx_clk[p];
    end
    initial begin
      tx_clk[p] = 1'b0;
      #(613 + 227 * p);
      forever #(PORT_HALF) tx_clk[p] = ~tx_clk[p];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Interfaces
  // -------------------------------------------------------------------------------------------
  ita_clk_rst_if crif (
      .core_clk(core_clk),
      .ctrl_clk(ctrl_clk)
  );
  ita_axis_if inj_if (.clk(ctrl_clk));
  ita_axis_if trap_if (.clk(ctrl_clk));
  ita_axil_if axil_if (.clk(ctrl_clk));
  ita_core_probe_if probe_if (.clk(core_clk));

  // Power-up: every reset input falls at 1 ps, before the first clock edge, so the reset
  // synchronizers assert asynchronously as they would in silicon (a reset held low from
  // time zero gives no edge to the simulator's edge-triggered model of them).
  initial begin
    crif.core_rst_n = 1'b1;
    crif.ctrl_rst_n = 1'b1;
    crif.rx_rst_n   = '1;
    crif.tx_rst_n   = '1;
    #1;
    crif.core_rst_n = 1'b0;
    crif.ctrl_rst_n = 1'b0;
    crif.rx_rst_n   = '0;
    crif.tx_rst_n   = '0;
  end

  logic [NP-1:0]       rx_tvalid;
  logic [NP-1:0][63:0] rx_tdata;
  logic [NP-1:0][ 7:0] rx_tkeep;
  logic [NP-1:0]       rx_tlast;
  logic [NP-1:0]       rx_tuser;
  logic [NP-1:0]       tx_tvalid;
  logic [NP-1:0]       tx_tready;
  logic [NP-1:0][63:0] tx_tdata;
  logic [NP-1:0][ 7:0] tx_tkeep;
  logic [NP-1:0]       tx_tlast;
  logic [NP-1:0]       tx_tuser;
  logic [NP-1:0]       tx_pause;

  for (genvar p = 0; p < NP; p++) begin : g_port
    ita_mac_rx_if rx_if (.clk(rx_clk[p]));
    ita_mac_tx_if tx_if (.clk(tx_clk[p]));
    assign rx_tvalid[p] = rx_if.tvalid;
    assign rx_tdata[p]  = rx_if.tdata;
    assign rx_tkeep[p]  = rx_if.tkeep;
    assign rx_tlast[p]  = rx_if.tlast;
    assign rx_tuser[p]  = rx_if.tuser;
    assign tx_if.tvalid = tx_tvalid[p];
    assign tx_if.tdata  = tx_tdata[p];
    assign tx_if.tkeep  = tx_tkeep[p];
    assign tx_if.tlast  = tx_tlast[p];
    assign tx_if.tuser  = tx_tuser[p];
    assign tx_tready[p] = tx_if.tready;
    assign tx_pause[p]  = tx_if.pause;
    assign tx_if.rst_n  = crif.tx_rst_n[p];
    initial begin
      ita_tb_vifs::rx[p] = rx_if;
      ita_tb_vifs::tx[p] = tx_if;
    end
  end

  assign inj_if.rst_n   = crif.ctrl_rst_n;
  assign trap_if.rst_n  = crif.ctrl_rst_n;
  assign axil_if.rst_n  = crif.ctrl_rst_n;
  assign probe_if.rst_n = crif.core_rst_n;

  initial begin
    ita_tb_vifs::inj   = inj_if;
    ita_tb_vifs::trap  = trap_if;
    ita_tb_vifs::axil  = axil_if;
    ita_tb_vifs::crif  = crif;
    ita_tb_vifs::probe = probe_if;
  end

  // -------------------------------------------------------------------------------------------
  // The switch
  // -------------------------------------------------------------------------------------------
  ita_esw #(
      .CFG(CFG)
  ) u_dut (
      .i_core_clk   (core_clk),
      .i_core_rst_n (crif.core_rst_n),
      .i_ctrl_clk   (ctrl_clk),
      .i_ctrl_rst_n (crif.ctrl_rst_n),
      .i_rx_clk     (rx_clk),
      .i_rx_rst_n   (crif.rx_rst_n[NP-1:0]),
      .i_tx_clk     (tx_clk),
      .i_tx_rst_n   (crif.tx_rst_n[NP-1:0]),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .i_rx_tkeep   (rx_tkeep),
      .i_rx_tlast   (rx_tlast),
      .i_rx_tuser   (rx_tuser),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  (tx_tready),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tkeep   (tx_tkeep),
      .o_tx_tlast   (tx_tlast),
      .o_tx_tuser   (tx_tuser),
      .i_tx_pause   (tx_pause),
      .i_inj_tvalid (inj_if.tvalid),
      .o_inj_tready (inj_if.tready),
      .i_inj_tdata  (inj_if.tdata),
      .i_inj_tkeep  (inj_if.tkeep),
      .i_inj_tlast  (inj_if.tlast),
      .o_trap_tvalid(trap_if.tvalid),
      .i_trap_tready(trap_if.tready),
      .o_trap_tdata (trap_if.tdata),
      .o_trap_tkeep (trap_if.tkeep),
      .o_trap_tlast (trap_if.tlast),
      .o_trap_tuser (trap_if.tuser),
      .i_axi_awvalid(axil_if.awvalid),
      .o_axi_awready(axil_if.awready),
      .i_axi_awaddr (axil_if.awaddr),
      .i_axi_awprot (axil_if.awprot),
      .i_axi_wvalid (axil_if.wvalid),
      .o_axi_wready (axil_if.wready),
      .i_axi_wdata  (axil_if.wdata),
      .i_axi_wstrb  (axil_if.wstrb),
      .o_axi_bvalid (axil_if.bvalid),
      .i_axi_bready (axil_if.bready),
      .o_axi_bresp  (axil_if.bresp),
      .i_axi_arvalid(axil_if.arvalid),
      .o_axi_arready(axil_if.arready),
      .i_axi_araddr (axil_if.araddr),
      .i_axi_arprot (axil_if.arprot),
      .o_axi_rvalid (axil_if.rvalid),
      .i_axi_rready (axil_if.rready),
      .o_axi_rdata  (axil_if.rdata),
      .o_axi_rresp  (axil_if.rresp),
      .o_irq        (axil_if.irq)
  );

  ita_tb_probe #(.CFG(CFG)) u_probe (.pif(probe_if));

  // -------------------------------------------------------------------------------------------
  // Watchdog and test selection
  // -------------------------------------------------------------------------------------------
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    // core_cycle starts from 0 at time 0 (its initial value is random before that)
    #1;
    wait (crif.core_cycle >= max_cycles);
    $error("watchdog: %0d core cycles without the end of the test", max_cycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  initial begin
    string name;
    ita_test_base t;
    if (!$value$plusargs("test=%s", name)) name = "random_unicast";
    #1;
    case (name)
      "random_unicast": begin
        ita_test_random_unicast x;
        x = new(CFG);
        t = x;
      end
      "reset_traffic": begin
        ita_test_reset_traffic x;
        x = new(CFG);
        t = x;
      end
      "buffer_exhaust": begin
        ita_test_buffer_exhaust x;
        x = new(CFG);
        t = x;
      end
      "line_rate": begin
        ita_test_line_rate x;
        x = new(CFG);
        t = x;
      end
      "parser_burst": begin
        ita_test_parser_burst x;
        x = new(CFG);
        t = x;
      end
      "idle_latency": begin
        ita_test_idle_latency x;
        x = new(CFG);
        t = x;
      end
      "model_parse": begin
        ita_test_model_parse x;
        x = new(CFG);
        t = x;
      end
      "table_writes": begin
        ita_test_table_writes x;
        x = new(CFG);
        t = x;
      end
      "table_range": begin
        ita_test_table_range x;
        x = new(CFG);
        t = x;
      end
      "interrupts": begin
        ita_test_interrupts x;
        x = new(CFG);
        t = x;
      end
      "reset_domains": begin
        ita_test_reset_domains x;
        x = new(CFG);
        t = x;
      end
      "routed": begin
        ita_test_routed x;
        x = new(CFG);
        t = x;
      end
      "route_change": begin
        ita_test_route_change x;
        x = new(CFG);
        t = x;
      end
      "driver": begin
        ita_test_driver x;
        x = new(CFG);
        t = x;
      end
      "mc_random": begin
        ita_test_mc_random x;
        x = new(CFG);
        t = x;
      end
      "edits": begin
        ita_test_edits x;
        x = new(CFG);
        t = x;
      end
      "learning": begin
        ita_test_learning x;
        x = new(CFG);
        t = x;
      end
      "counters": begin
        ita_test_counters x;
        x = new(CFG);
        t = x;
      end
      "trace": begin
        ita_test_trace x;
        x = new(CFG);
        t = x;
      end
      "capture": begin
        ita_test_capture x;
        x = new(CFG);
        t = x;
      end
      "obs_exact": begin
        ita_test_obs_exact x;
        x = new(CFG);
        t = x;
      end
      "trace_copies": begin
        ita_test_trace_copies x;
        x = new(CFG);
        t = x;
      end
      "cap_join": begin
        ita_test_cap_join x;
        x = new(CFG);
        t = x;
      end
      "mc_target": begin
        ita_test_mc_target x;
        x = new(CFG);
        t = x;
      end
      "incast": begin
        ita_test_incast x;
        x = new(CFG);
        t = x;
      end
      "dwrr": begin
        ita_test_dwrr x;
        x = new(CFG);
        t = x;
      end
      "shaper": begin
        ita_test_shaper x;
        x = new(CFG);
        t = x;
      end
      "slow_port": begin
        ita_test_slow_port x;
        x = new(CFG);
        t = x;
      end
      "early_drops": begin
        ita_test_early_drops x;
        x = new(CFG);
        t = x;
      end
      "inject_runt": begin
        ita_test_inject_runt x;
        x = new(CFG);
        t = x;
      end
      "flood_order": begin
        ita_test_flood_order x;
        x = new(CFG);
        t = x;
      end
      "queue_cells": begin
        ita_test_queue_cells x;
        x = new(CFG);
        t = x;
      end
      default: begin
        $error("unknown test %s", name);
        $display("TEST FAILED: unknown test");
        $finish;
      end
    endcase
    t.run();
    $finish;
  end
endmodule : ita_tb_top
