// ita_bmqm_ped_evt: the editor's drop events into BM's event merge (i_evt_drop_ped): a random
// DROP_TX_DISABLED event now and then, held while o_evt_drop_ped_busy is high (the editor's
// one-entry retry). Counts the events BM took.
class ita_bmqm_ped_evt;
  virtual ita_tb_bmqm_if vif;
  int unsigned pct = 3;  // chance of a new event in a cycle without one
  cnt_evt_t cur;
  bit held;  // cur was driven last cycle and is still owed
  int unsigned n_sent = 0;  // events BM took (cycle without busy)
  int unsigned n_held = 0;  // cycles an event waited while busy

  function new(virtual ita_tb_bmqm_if vif);
    this.vif = vif;
    cur      = '0;
    held     = 0;
  endfunction

  function void flush();
    cur  = '0;
    held = 0;
  endfunction

  // The event driven in the previous cycle was taken unless BM was busy then.
  function void step(bit busy_prev);
    if (!vif.rst_n) begin
      flush();
    end else begin
      if (held && !busy_prev) begin
        held = 0;
        n_sent++;
      end else if (held) begin
        n_held++;
      end
      if (!held && ($urandom_range(0, 99) < pct)) begin
        cur.vld   = 1'b1;
        cur.idx   = 8'(DROP_TX_DISABLED);
        cur.bytes = len_t'($urandom_range(60, 9216));
        held      = 1;
      end
    end
    if (held) begin
      vif.evt_drop_ped <= cur;
    end else begin
      drive_idle();
    end
  endfunction

  // No event this cycle (the fields carry garbage).
  function void drive_idle();
    cnt_evt_t g;
    g = cnt_evt_t'($bits(cnt_evt_t)'($urandom));
    g.vld = 1'b0;
    vif.evt_drop_ped <= g;
  endfunction
endclass : ita_bmqm_ped_evt
