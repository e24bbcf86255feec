// ita_cc_test_ram_fifo: the RAM-backed FIFO ita_ram_fifo against its header, with FILL = 0
// (a queue) or FILL = 1 (a free list): after reset the sweep pushes 0..D-1, one per cycle in
// the D cycles after the reset, and o_init_done rises exactly when the last of them is in;
// pushes and pops, one of each per cycle at most, under rate phases that run the FIFO full
// and empty, a push and a pop in one cycle on an empty, a one-entry and a full FIFO. Every
// cycle: o_count equals pushes minus pops up to the previous cycle, o_head_vld is high
// exactly while that count is not zero (so an entry pushed into an empty FIFO is at the head
// the next cycle), and o_head is the oldest entry. With FILL = 1 the test uses the FIFO as a
// free list (it pops values and pushes them back later in a random order) and also pops
// during the sweep. Synchronous resets at random times.
//   +cycles=N
class ita_cc_test_ram_fifo #(
    int unsigned W    = 12,
    int unsigned AW   = 4,
    bit          FILL = 1'b0
) extends ita_cc_test_base;
  localparam int unsigned D = 1 << AW;
  virtual ita_tb_cc_rfifo_if #(W, AW) vif;
  int unsigned cycles = 40000;
  logic [W-1:0] q[$];  // model: entries held, oldest first
  logic [W-1:0] out[$];  // FILL: values popped, to push back later
  int unsigned fill_n;  // FILL: sweep pushes done since the reset
  int unsigned n_push = 0;
  int unsigned n_pop = 0;
  int unsigned n_full = 0;
  int unsigned n_both_empty = 0;  // push and pop in one cycle with one entry held
  int unsigned n_both_full = 0;
  int unsigned n_resets = 0;
  int unsigned n_fill_pop = 0;

  function new(virtual ita_tb_cc_rfifo_if #(W, AW) vif);
    this.vif = vif;
    name = FILL ? "ram_fifo_fill" : "ram_fifo";
    void'($value$plusargs("cycles=%d", cycles));
  endfunction

  task automatic nedge();
    @(negedge vif.clk);
    #1;
  endtask

  task automatic do_reset(int unsigned n);
    vif.rst_n = 1'b0;
    vif.push  = 1'b0;
    vif.pop   = 1'b0;
    repeat (n) nedge();
    vif.rst_n = 1'b1;
    q.delete();
    out.delete();
    fill_n = 0;
  endtask

  virtual task run();
    int unsigned push_rate;
    int unsigned pop_rate;
    int unsigned phase_left;
    vif.push_data = '0;
    nedge();
    do_reset(3);
    phase_left = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      bit sweeping;
      bit do_pop;
      bit do_push;
      if (phase_left == 0) begin
        case ($urandom % 4)
          0: begin
            push_rate = 90;
            pop_rate  = 20;
          end
          1: begin
            push_rate = 20;
            pop_rate  = 90;
          end
          2: begin
            push_rate = 100;
            pop_rate  = 100;
          end
          default: begin
            push_rate = 10 + $urandom % 90;
            pop_rate  = 10 + $urandom % 90;
          end
        endcase
        phase_left = 30 + $urandom % 200;
      end
      phase_left--;
      if ($urandom % 4000 == 0) begin
        do_reset(1 + $urandom % 3);
        n_resets++;
      end
      // State after the last edge
      sweeping = FILL && (fill_n < D);
      check(32'(vif.count) == q.size(), $sformatf(
            "o_count %0d, %0d entries held", vif.count, q.size()));
      check(vif.head_vld == (q.size() != 0), $sformatf(
            "o_head_vld %0b with %0d entries", vif.head_vld, q.size()));
      if (vif.head_vld && q.size() != 0) begin
        check(vif.head == q[0], $sformatf("o_head %h, oldest entry %h", vif.head, q[0]));
      end
      if (FILL) begin
        check(vif.init_done == !sweeping, $sformatf(
              "o_init_done %0b after %0d sweep pushes", vif.init_done, fill_n));
      end else begin
        check(vif.init_done, "o_init_done low without a sweep");
      end
      if (q.size() == D) n_full++;
      // Inputs for the next edge
      do_pop  = (q.size() != 0) && (($urandom % 100) < pop_rate);
      do_push = !sweeping && ((q.size() < D) || do_pop) && (($urandom % 100) < push_rate);
      if (FILL && do_push && out.size() == 0) do_push = 1'b0;
      vif.pop  = do_pop;
      vif.push = do_push;
      if (do_push) begin
        if (FILL) begin
          int unsigned k;
          k = $urandom % out.size();
          vif.push_data = out[k];
          out.delete(k);
        end else begin
          vif.push_data = W'($urandom);
        end
      end else begin
        vif.push_data = W'($urandom);
      end
      if (do_pop && do_push && q.size() == 1) n_both_empty++;
      if (do_pop && do_push && q.size() == D) n_both_full++;
      if (do_pop && sweeping) n_fill_pop++;
      // Model of the edge: the pop takes the oldest, then the push (or the sweep) appends
      if (do_pop) begin
        logic [W-1:0] v;
        v = q.pop_front();
        if (FILL) out.push_back(v);
        n_pop++;
      end
      if (sweeping) begin
        q.push_back(W'(fill_n));
        fill_n++;
      end else if (do_push) begin
        q.push_back(vif.push_data);
        n_push++;
      end
      nedge();
    end
    $display({"%s: %0d pushes, %0d pops, %0d resets, %0d cycles full, %0d push+pop at one entry, ",
              "%0d at full, %0d pops during the sweep"}, name, n_push, n_pop, n_resets, n_full,
               n_both_empty, n_both_full, n_fill_pop);
    // (A full free list has nothing left to push back: push and pop at full is for FILL = 0.)
    check(n_full > 50 && n_both_empty > 20 && (FILL || n_both_full > 5) && n_resets > 3,
          "full FIFO, push and pop at one entry or at full, or resets not reached");
    if (FILL) check(n_fill_pop > 0, "no pop during the sweep");
  endtask
endclass : ita_cc_test_ram_fifo
