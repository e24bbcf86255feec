// ita_cc_test_skid: the skid buffer ita_skid_buf against its header: items pass in order,
// each exactly once, with their data; an offered output item stays valid and stable until
// taken; the oldest item held is always the one offered (one cycle from input to output);
// the buffer holds two items, so o_ready is high exactly while fewer than two are held and
// a consumer that is always ready never stalls the producer (one item per cycle in a phase
// with both sides always active); o_ready and o_valid do not change when i_ready changes
// within a cycle (no combinational path). Rate phases of both sides, synchronous resets at
// random times (held items are dropped, the buffer comes out empty).
//   +cycles=N
class ita_cc_test_skid extends ita_cc_test_base;
  virtual ita_tb_cc_skid_if #(16) vif;
  int unsigned cycles = 40000;
  logic [15:0] held[$];  // accepted, not yet delivered, oldest first
  int unsigned n_in = 0;
  int unsigned n_out = 0;
  int unsigned n_resets = 0;
  int unsigned n_two = 0;  // cycles with two items held

  function new(virtual ita_tb_cc_skid_if #(16) vif);
    this.vif = vif;
    name = "skid";
    void'($value$plusargs("cycles=%d", cycles));
  endfunction

  task automatic nedge();
    @(negedge vif.clk);
    #1;
  endtask

  virtual task run();
    int unsigned in_rate;
    int unsigned out_rate;
    bit full_phase;
    bit prev_offer;  // o_valid high and not taken at the last edge
    logic [15:0] prev_data;
    int unsigned phase_left;
    int unsigned full_cycles;
    int unsigned full_outs;
    vif.rst_n   = 1'b0;
    vif.i_valid = 1'b0;
    vif.i_ready = 1'b0;
    vif.i_data  = '0;
    repeat (3) nedge();
    vif.rst_n   = 1'b1;
    prev_offer  = 1'b0;
    phase_left  = 0;
    full_cycles = 0;
    full_outs   = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      bit in_take;
      bit out_take;
      nedge();
      if (phase_left == 0) begin
        full_phase = ($urandom % 5) == 0;
        full_age   = 0;
        in_rate    = 10 + $urandom % 91;
        out_rate   = ($urandom % 6 == 0) ? 0 : 10 + $urandom % 91;
        phase_left = 50 + $urandom % 300;
      end
      phase_left--;
      // A reset now and then
      if ($urandom % 3000 == 0) begin
        vif.rst_n = 1'b0;
        repeat (2 + $urandom % 3) nedge();
        vif.rst_n = 1'b1;
        held.delete();
        vif.i_valid = 1'b0;
        prev_offer = 1'b0;
        full_age = 0;
        n_resets++;
        check(!vif.o_valid && vif.o_ready, "not empty after a reset");
        continue;
      end
      // Outputs as the last edge left them
      if (prev_offer) begin
        check(vif.o_valid && vif.o_data == prev_data, "offered item changed before it was taken");
      end
      check(vif.o_valid == (held.size() != 0), $sformatf(
            "o_valid %0b with %0d items held", vif.o_valid, held.size()));
      if (vif.o_valid && held.size() != 0) begin
        check(vif.o_data == held[0], $sformatf("o_data %h, oldest item %h", vif.o_data, held[0]));
      end
      check(vif.o_ready == (held.size() < 2), $sformatf(
            "o_ready %0b with %0d items held", vif.o_ready, held.size()));
      if (held.size() == 2) n_two++;
      // No path from i_ready to o_ready or o_valid within the cycle
      begin
        logic r0;
        logic v0;
        r0 = vif.o_ready;
        v0 = vif.o_valid;
        vif.i_ready = !vif.i_ready;
        #1;
        check(vif.o_ready == r0 && vif.o_valid == v0, "o_ready or o_valid follows i_ready");
        vif.i_ready = !vif.i_ready;
        #1;
      end
      // Inputs for the next edge: an offered item is held until taken
      if (!vif.i_valid || in_take_last) begin
        vif.i_valid = full_phase || (($urandom % 100) < in_rate);
        vif.i_data  = 16'($urandom);
      end
      vif.i_ready = full_phase || (($urandom % 100) < out_rate);
      in_take     = vif.i_valid && vif.o_ready;
      out_take    = vif.o_valid && vif.i_ready;
      // Both sides always active: after the first cycles of the phase, an item in and an
      // item out every cycle.
      if (full_phase) begin
        full_cycles++;
        if (out_take) full_outs++;
        if (full_age >= 3) check(in_take && out_take, "full rate: a cycle without an item");
        full_age++;
      end else begin
        full_age = 0;
      end
      if (out_take) begin
        void'(held.pop_front());
        n_out++;
      end
      if (in_take) begin
        held.push_back(vif.i_data);
        n_in++;
      end
      in_take_last = in_take;
      prev_offer   = vif.o_valid && !vif.i_ready;
      prev_data    = vif.o_data;
    end
    $display({"skid: %0d in, %0d out, %0d resets, %0d cycles with two held; ",
              "%0d of %0d cycles with an output in full-rate phases"}, n_in, n_out, n_resets,
               n_two, full_outs, full_cycles);
    check(n_out > cycles / 4 && n_two > 100 && n_resets > 3 && full_cycles > 1000,
          "too little traffic, no full buffer or no full-rate phase");
  endtask

  bit in_take_last = 1'b1;
  int unsigned full_age = 0;
endclass : ita_cc_test_skid
