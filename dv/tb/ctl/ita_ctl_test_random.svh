// ita_ctl_test_random: a random mix of register writes and reads (mapped and unmapped,
// random strobes and low address bits), table accesses with random plans (delays, unit
// errors, timeouts with a random short TA_TIMEOUT, late and spurious answers), and a write
// and a read in flight at once (different register groups, so the order of the two does not
// change the values), with random master timing and B/R back-pressure. Configuration outputs
// after every per-port and router MAC write; a full register dump at the end.
//   +ops=N  number of operations
class ita_ctl_test_random extends ita_ctl_test_base;
  int unsigned ops = 600;

  function new(virtual ita_tb_ctl_axi_if axi, virtual ita_tb_ctl_core_if core, int unsigned nports,
               int unsigned lanes, int unsigned nqueues, int unsigned ncells,
               int unsigned max_frame, int unsigned npds);
    super.new(axi, core, nports, lanes, nqueues, ncells, max_frame, npds);
    name = "random";
    void'($value$plusargs("ops=%d", ops));
  endfunction

  // Group of a register for the concurrent pairs: 1 scratch, 2 router MAC, 3 table window,
  // 4 interrupts, 5 ports, 6 constants, 0 unmapped.
  function int group_of(logic [15:0] a);
    int idx;
    case (m.decode(
        a, idx
    ))
      ita_ctl_reg_model::K_SCRATCH: return 1;
      ita_ctl_reg_model::K_RMAC_LO, ita_ctl_reg_model::K_RMAC_HI: return 2;
      ita_ctl_reg_model::K_TA_INDEX, ita_ctl_reg_model::K_TA_TIMEOUT,
      ita_ctl_reg_model::K_TA_WDATA, ita_ctl_reg_model::K_TA_RDATA,
      ita_ctl_reg_model::K_TA_STATUS, ita_ctl_reg_model::K_TA_CTRL:
      return 3;
      ita_ctl_reg_model::K_IRQ_SUMMARY, ita_ctl_reg_model::K_IRQ_STATUS,
      ita_ctl_reg_model::K_IRQ_MASK, ita_ctl_reg_model::K_IRQ_PENDING,
      ita_ctl_reg_model::K_IRQ_SET, ita_ctl_reg_model::K_IRQ_USTATUS,
      ita_ctl_reg_model::K_IRQ_UMASK:
      return 4;
      ita_ctl_reg_model::K_PORT_CTRL, ita_ctl_reg_model::K_PORT_MAX_LEN: return 5;
      ita_ctl_reg_model::K_NONE: return 0;
      default: return 6;
    endcase
  endfunction

  // A random address: mostly mapped writable registers, some read-only and unmapped.
  function logic [15:0] rand_addr(bit for_write);
    logic [15:0] a[$];
    a = '{
        16'h0018,
        16'h0030,
        16'h0034,
        16'h0104,
        16'h0110,
        16'h0114,
        16'h0118,
        16'h011C,
        16'h0208,
        16'h0204,
        16'h0210
    };
    for (int u = 0; u < ita_ctl_reg_model::IRQ_UNITS; u++) a.push_back(16'h0284 + 16'(8 * u));
    for (int u = 0; u < ita_ctl_reg_model::IRQ_UNITS; u++) a.push_back(16'h0280 + 16'(8 * u));
    for (int p = 0; p < nports; p++) begin
      a.push_back(16'h1000 + 16'(16 * p));
      a.push_back(16'h1004 + 16'(16 * p));
    end
    if (!for_write) begin
      a.push_back(16'h0000);
      a.push_back(16'h0008);
      a.push_back(16'h000C);
      a.push_back(16'h0010);
      a.push_back(16'h0014);
      a.push_back(16'h010C);
      a.push_back(16'h0120);
      a.push_back(16'h012C);
      a.push_back(16'h0200);
      a.push_back(16'h020C);
    end
    case ($urandom % 10)
      0: return 16'($urandom);  // anywhere (mostly unmapped)
      1: return 16'h1000 + 16'(16 * nports) + 16'($urandom % 64);  // past the last port
      default: return a[$urandom%a.size()] | 16'($urandom % 4);
    endcase
  endfunction

  task automatic rand_write(logic [15:0] a);
    int idx;
    logic [31:0] d;
    d = $urandom;
    if (m.decode(a, idx) == ita_ctl_reg_model::K_IRQ_SET) d &= $urandom;
    // TA_CTRL is written by rand_ta(), TA_TIMEOUT only with bounded values
    if (m.decode(a, idx) inside {ita_ctl_reg_model::K_TA_CTRL, ita_ctl_reg_model::K_TA_TIMEOUT})
      a = 16'h0018;
    wr(a, d, ($urandom % 3 == 0) ? 4'($urandom) : 4'hF);
    if (group_of(a) == 2 || group_of(a) == 5) check_config();
  endtask

  task automatic rand_ta();
    logic [1:0] bresp;
    int delay;
    if ($urandom % 4 == 0) wr(16'h0108, 32'(5 + $urandom % 40));
    else if ($urandom % 4 == 0) wr(16'h0108, 32'd4096);
    ta_window(20'($urandom), {$urandom, $urandom, $urandom, $urandom});
    delay = $urandom % 50;
    if ($urandom % 8 == 0) delay = -1;
    resp.push(delay, ($urandom % 6) == 0, ($urandom % 5) == 0, ($urandom % 7) == 0);
    ta_go($urandom, ($urandom % 3 == 0) ? 4'($urandom) : 4'hF, bresp);
  endtask

  virtual task body();
    core.init_done = 1'b1;
    repeat (3) @(negedge core.clk);
    m.init_done = 1'b1;
    m.irq_status[5] = 1'b1;
    resp.random_default = 1'b0;
    resp.b2b = $test$plusargs("b2b");
    wr(16'h0108, 32'd200);
    for (int i = 0; i < ops; i++) begin
      case ($urandom % 8)
        0, 1: rand_write(rand_addr(1'b1));
        2, 3: begin
          logic [15:0] a;
          a = rand_addr(1'b0);
          if (group_of(a) != 6 || a[15:2] != 14'h0008) rd_chk(a);  // not TS_LO
        end
        4: rand_ta();
        default: begin
          // A write and a read in flight together, in different groups
          logic [15:0] aw;
          logic [15:0] ar;
          aw = rand_addr(1'b1);
          do ar = rand_addr(1'b0); while (group_of(ar) == group_of(aw) && group_of(ar) != 0);
          if (group_of(ar) == 6 && ar[15:2] == 14'h0008) ar = 16'h0000;
          fork
            rand_write(aw);
            rd_chk(ar);
          join
        end
      endcase
    end
    dump_check();
    check_config();
    check_irq_level();
  endtask
endclass : ita_ctl_test_random
