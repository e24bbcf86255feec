// ita_sch_test_errors: the table errors of section Tables under light traffic: reads and
// writes of an index out of range in each table, any write of TBL_SCH_STATE, a write of weight
// 0, a write with a rate or a burst bit above the configuration's width: err = 1, nothing
// changed (every entry read back against the model afterwards). A write with reserved bits set
// and clr set: no err, reserved bits read back as 0. A request for another unit's table: no
// response (o_ta_rsp stays zero).
class ita_sch_test_errors extends ita_sch_test_base;
  function new(ita_sch_env env);
    super.new("errors", env);
  endfunction

  task body();
    logic [127:0] d;
    logic [127:0] good;
    int unsigned bad_q[$];
    int unsigned bad_p[$];
    int unsigned bad_s[$];
    ita_sch_ta_op op;
    random_load(2, 10);
    // A known configuration to see that the failed writes change nothing.
    for (int g = 0; g < TQ; g++) set_queue(g, g % 2, 1'b0, 3 + g % 7, 100 + g, 50 + g);
    for (int p = 0; p < NP; p++) set_port(p, 1'b0, p % 8, p, 300 + p, 70 + p);
    bad_q = '{TQ, TQ + 1, 127, 128, 255, 'hFFFFF};
    bad_p = '{NP, NP + 1, 15, 16, 'h80, 'hFFFFF};
    bad_s = '{TQ, 127, SPEC_STATE_PORT + NP, SPEC_STATE_PORT + 15, 'hFF, 'h100, 'hFFFFF};
    foreach (bad_q[k]) begin
      env.ta_read(TBL_SCH_QUEUE, bad_q[k], d);
      env.ta_write(TBL_SCH_QUEUE, bad_q[k], queue_cfg(1, 1, 5, 10, 10), 1'b1);
    end
    foreach (bad_p[k]) begin
      env.ta_read(TBL_SCH_PORT, bad_p[k], d);
      env.ta_write(TBL_SCH_PORT, bad_p[k], port_cfg(1, 1, 1, 10, 10), 1'b1);
    end
    foreach (bad_s[k]) env.ta_read(TBL_SCH_STATE, bad_s[k], d);
    env.ta_write(TBL_SCH_STATE, 0, '0, 1'b1);
    env.ta_write(TBL_SCH_STATE, TQ - 1, '1, 1'b1);
    env.ta_write(TBL_SCH_STATE, SPEC_STATE_PORT, '0, 1'b1);
    for (int k = 0; k < 8; k++) begin
      int g;
      int p;
      g = $urandom_range(0, TQ - 1);
      p = $urandom_range(0, NP - 1);
      // weight 0
      env.ta_write(TBL_SCH_QUEUE, g, queue_cfg(1, 1, 0, 10, 10), 1'b1);
      // rate bit above the width
      d = queue_cfg(1, 1, 4, 10, 10);
      d[32+$urandom_range(SPEC_RATE_W, 19)] = 1'b1;
      env.ta_write(TBL_SCH_QUEUE, g, d, 1'b1);
      d = port_cfg(1, 2, 3, 10, 10);
      d[32+$urandom_range(SPEC_RATE_W, 19)] = 1'b1;
      env.ta_write(TBL_SCH_PORT, p, d, 1'b1);
      // burst bit above the width
      d = queue_cfg(1, 1, 4, 10, 10);
      d[64+$urandom_range(SPEC_BURST_W, 19)] = 1'b1;
      env.ta_write(TBL_SCH_QUEUE, g, d, 1'b1);
      d = port_cfg(1, 2, 3, 10, 10);
      d[64+$urandom_range(SPEC_BURST_W, 19)] = 1'b1;
      env.ta_write(TBL_SCH_PORT, p, d, 1'b1);
    end
    read_everything();
    // Reserved bits set: no error, read back as 0 (the model's read has them 0).
    good = queue_cfg(1, 0, 9, 1000, 500);
    d = ~queue_cfg(1'b1, 1'b1, 255, (1 << 20) - 1, (1 << 20) - 1) | good;
    env.ta_write(TBL_SCH_QUEUE, TQ - 1, d, 1'b0);
    good = port_cfg(0, 5, 33, 1000, 500);
    d = ~port_cfg(1'b1, 7, 63, (1 << 20) - 1, (1 << 20) - 1) | good;
    env.ta_write(TBL_SCH_PORT, NP - 1, d, 1'b0);
    // Largest legal values.
    env.ta_write(TBL_SCH_QUEUE, 0, queue_cfg(
                 1, 0, 255, (1 << SPEC_RATE_W) - 1, (1 << SPEC_BURST_W) - 1), 1'b0);
    env.ta_write(TBL_SCH_PORT, 0, port_cfg(0, 7, 63, (1 << SPEC_RATE_W) - 1, (1 << SPEC_BURST_W) - 1
                 ), 1'b0);
    // Another unit's table: no response from this unit.
    op = new(TBL_QM_QUEUE, 0, 1'b0, '0);
    env.ta_issue(op);
    env.ta_wait(op);
    op = new(TBL_BM_STATUS, 0, 1'b1, '1);
    env.ta_issue(op);
    env.ta_wait(op);
    read_everything();
    env.ticks(2000);
  endtask
endclass : ita_sch_test_errors
