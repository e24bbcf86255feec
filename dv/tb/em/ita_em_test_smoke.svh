// ita_em_test_smoke: directed cases of the exact-match engine, each with a hand-written
// expectation (which also checks the model) besides the model's cycle-by-cycle comparison:
// table 0, table 1 and CAM hits with their location; an entry in a bucket other than its hash
// misses; priority table 0 > table 1 > CAM, lowest way, lowest slot; hit bits (source lookup
// with learn only; kept by a table-access write); error responses (index out of range, a valid
// entry with a destination the resolver cannot act on) and what is not an error; no answer for
// another unit's table; a held read replaced by a newer request; o_ta_stall under full-rate
// lookups; then a short random phase with table access while the learn engine inserts.
class ita_em_test_smoke extends ita_em_test_base;
  function new(ita_em_env env);
    super.new("smoke", env);
  endfunction

  // Look the key up (both lookups, every cycle) for a while, then compare the model's result
  // for it with the hand-written expectation.
  task expect_lookup(em_key_t k, em_result_t exp, string what);
    em_result_t m;
    env.focus.delete();
    env.focus.push_back(k);
    env.focus_pct = 100;
    env.focus_near_pct = 10;
    env.ticks(12);
    m = env.model.lookup_at(k, env.n);
    if (m !== exp) begin
      env.error(
          $sformatf(
          "smoke: %s: model says %s, hand expectation %s", what, env.res_str(m), env.res_str(exp)));
    end
  endtask

  function em_result_t exp_hit(em_entry_t e, int unsigned where, int unsigned loc);
    em_result_t r;
    r.hit = 1'b1;
    r.dest = stored(e).dest;
    r.is_static = e.is_static;
    r.mirror = e.mirror;
    r.copy_cpu = e.copy_cpu;
    r.where = 2'(where);
    r.loc = 16'(loc);
    return r;
  endfunction

  task expect_rsp(ita_em_ta_op op, bit err, string what);
    if (!op.done) env.error($sformatf("smoke: %s: no response", what));
    else if (op.rsp_err !== err) env.error($sformatf("smoke: %s: err %0b", what, op.rsp_err));
  endtask

  task body();
    em_key_t k[10];
    em_entry_t e[10];
    em_entry_t e2;
    em_result_t miss;
    int unsigned b;
    ita_em_ta_op op;
    ita_em_ta_op op2;
    miss = '0;
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    foreach (k[i]) k[i] = env.rand_key();

    // Empty table after the init sweep.
    read_wait(0, 0);
    read_wait(1, 4 * nb - 1);
    read_wait(2, ncam - 1);
    expect_lookup('0, miss, "all-zero key after init");

    // One entry in each table.
    e[1] = mk_entry(k[1]);
    b = env.model.bucket(0, k[1]);
    write_wait(0, 4 * b + 2, e[1]);
    expect_lookup(k[1], exp_hit(e[1], 0, 4 * b + 2), "table 0 way 2");
    e[2] = mk_entry(k[2]);
    b = env.model.bucket(1, k[2]);
    write_wait(1, 4 * b + 0, e[2]);
    expect_lookup(k[2], exp_hit(e[2], 1, 4 * b), "table 1 way 0");
    e[3] = mk_entry(k[3]);
    write_wait(2, ncam - 1, e[3]);
    expect_lookup(k[3], exp_hit(e[3], 2, ncam - 1), "CAM last slot");

    // In a bucket other than its hash: not found.
    e[4] = mk_entry(k[4]);
    b = env.model.bucket(0, k[4]);
    write_wait(0, 4 * ((b + 1) % nb) + 1, e[4]);
    if (env.model.bucket(1, k[4]) != b) write_wait(1, 4 * b + 1, e[4]);
    expect_lookup(k[4], miss, "entry outside its hash bucket");

    // Priority: CAM < table 1 < table 0, lowest way, lowest slot.
    e[5] = mk_entry(k[5]);
    write_wait(2, 0, e[5]);
    expect_lookup(k[5], exp_hit(e[5], 2, 0), "CAM only");
    e2 = mk_entry(k[5]);
    b  = env.model.bucket(1, k[5]);
    write_wait(1, 4 * b + 3, e2);
    expect_lookup(k[5], exp_hit(e2, 1, 4 * b + 3), "table 1 over CAM");
    e2 = mk_entry(k[5]);
    b  = env.model.bucket(0, k[5]);
    write_wait(0, 4 * b + 3, e2);
    expect_lookup(k[5], exp_hit(e2, 0, 4 * b + 3), "table 0 over table 1");
    e[6] = mk_entry(k[5]);
    write_wait(0, 4 * b + 1, e[6]);
    expect_lookup(k[5], exp_hit(e[6], 0, 4 * b + 1), "way 1 over way 3");
    e[6].valid = 1'b0;
    write_wait(0, 4 * b + 1, e[6]);
    expect_lookup(k[5], exp_hit(e2, 0, 4 * b + 3), "way 1 invalidated");
    e2.valid = 1'b0;
    write_wait(0, 4 * b + 3, e2);
    b = env.model.bucket(1, k[5]);
    write_wait(1, 4 * b + 3, e2);
    expect_lookup(k[5], exp_hit(e[5], 2, 0), "both tables invalidated");
    if (ncam >= 3) begin
      e[7] = mk_entry(k[7]);
      e2   = mk_entry(k[7]);
      write_wait(2, 2, e2);
      write_wait(2, 1, e[7]);
      expect_lookup(k[7], exp_hit(e[7], 2, 1), "CAM slot 1 over slot 2");
    end
    e[5].valid = 1'b0;
    write_wait(2, 0, e[5]);
    expect_lookup(k[5], miss, "all copies invalidated");

    // Hit bits: a destination hit or a source hit without learn leaves it, a source hit
    // with learn sets it, a table-access write keeps it.
    e[8] = mk_entry(k[8]);
    b = env.model.bucket(0, k[8]);
    write_wait(0, 4 * b, e[8]);
    env.focus.delete();
    env.focus.push_back(k[8]);
    env.sfocus.delete();
    env.sfocus.push_back(env.rand_key());
    env.focus_pct = 100;
    env.ticks(20);
    op = ta_read(0, 4 * b);
    env.wait_ta();
    if (!op.done || op.rdata[127] !== 1'b0) env.error("smoke: destination hits set the hit bit");
    env.sfocus.delete();
    env.sfocus.push_back(k[8]);
    env.learn_pct = 0;
    env.ticks(20);
    op = ta_read(0, 4 * b);
    env.wait_ta();
    if (!op.done || op.rdata[127] !== 1'b0) env.error("smoke: source hit without learn set it");
    env.learn_pct = 100;
    env.ticks(20);
    op = ta_read(0, 4 * b);
    env.wait_ta();
    if (!op.done || op.rdata[127] !== 1'b1) env.error("smoke: source hit did not set it");
    if (op.done && op.rdata[126:76] !== '0) env.error("smoke: reserved bits read not zero");
    if (op.done && op.rdata[75:0] !== stored(e[8])) env.error("smoke: entry read back differs");
    env.sfocus.delete();
    env.focus.delete();
    env.focus.push_back(k[2]);
    env.focus.push_back(k[3]);
    env.ticks(30);
    op = ta_read(1, 4 * env.model.bucket(1, k[2]));
    env.wait_ta();
    if (!op.done || op.rdata[127] !== 1'b1) env.error("smoke: table 1 hit bit not set");
    op = ta_read(2, ncam - 1);
    env.wait_ta();
    if (!op.done || op.rdata[127] !== 1'b1) env.error("smoke: CAM hit bit not set");
    env.focus.delete();
    env.focus_pct = 0;
    env.learn_pct = 85;
    e2 = e[8];
    e2.dest = rand_dest();
    write_wait(0, 4 * b, e2);
    op = ta_read(0, 4 * b);
    env.wait_ta();
    if (!op.done || op.rdata[127] !== 1'b1) env.error("smoke: a write cleared the hit bit");

    // Errors and their absence.
    for (int unsigned t = 0; t < 3; t++) begin
      int unsigned d;
      d  = env.model.depth(t);
      op = ta_read(t, d);
      env.wait_ta();
      expect_rsp(op, 1'b1, $sformatf("read table %0d index %0d", t, d));
      op = ta_write(t, d, mk_entry(env.rand_key()));
      env.wait_ta();
      expect_rsp(op, 1'b1, $sformatf("write table %0d index %0d", t, d));
      op = ta_read(t, (1 << TA_INDEX_W) - 1);
      env.wait_ta();
      expect_rsp(op, 1'b1, $sformatf("read table %0d top index", t));
      op = ta_write(t, d + 1 + $urandom_range(0, 100), mk_entry(env.rand_key()));
      env.wait_ta();
      expect_rsp(op, 1'b1, $sformatf("write table %0d beyond the end", t));
      // A valid entry with a port past the CPU port or a group past the last: error, not
      // written.
      e2 = mk_entry(env.rand_key());
      e2.dest.kind = EMD_PORT;
      e2.dest.index = GROUP_W'(env.nports + 1);
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b1, $sformatf("table %0d, port %0d", t, env.nports + 1));
      if (bad_group_exists()) begin
        e2.dest.kind = EMD_GROUP;
        e2.dest.index = GROUP_W'(env.ngroups);
        op = ta_write(t, 1, e2);
        env.wait_ta();
        expect_rsp(op, 1'b1, $sformatf("table %0d, group %0d", t, env.ngroups));
      end else if (t == 0) begin
        $display("smoke: every group index is below the group count: no bad group to write");
      end
      e2.dest = bad_dest();
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b1, $sformatf("table %0d, random bad destination", t));
      read_wait(t, 1);
      // Not errors: the CPU port, the last group, discard and trap with any index, and an
      // invalid entry with a bad destination.
      e2.dest.kind = EMD_PORT;
      e2.dest.index = GROUP_W'(env.nports);
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b0, $sformatf("table %0d, CPU port", t));
      e2.dest.kind = EMD_GROUP;
      e2.dest.index = GROUP_W'(env.ngroups - 1);
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b0, $sformatf("table %0d, last group", t));
      e2.dest.kind = EMD_DISCARD;
      e2.dest.index = '1;
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b0, $sformatf("table %0d, discard", t));
      e2.dest.kind = EMD_TRAP;
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b0, $sformatf("table %0d, trap", t));
      e2.valid = 1'b0;
      e2.dest = bad_dest();
      op = ta_write(t, 1, e2);
      env.wait_ta();
      expect_rsp(op, 1'b0, $sformatf("table %0d, invalid entry with a bad destination", t));
      op = ta_read(t, 1);
      env.wait_ta();
      if (op.done && op.rdata[75:0] !== stored(e2))
        env.error("smoke: invalid entry not written as is");
    end

    // Tables of other units: no answer.
    op = new(1'b0, TBL_RSV_VLAN, 0, '0);
    env.ta_push(op);
    op = new(1'b1, TBL_NONE, 3, '1);
    env.ta_push(op);
    op = new(1'b0, TBL_OBS_DROP_CNT, 1, '0);
    env.ta_push(op);
    env.wait_ta();

    // A held bucket read replaced by a newer request: only the newer one is answered.
    env.lkp_pct = 100;
    for (int i = 0; i < 4; i++) begin
      op = new(1'b0, tid(i % 2), $urandom_range(0, 4 * nb - 1), '0);
      op2 = new(1'b0, tid((i < 2) ? 2 : 1 - i % 2), $urandom_range(0, ncam - 1), '0);
      op.replace_delay = 2 + i;
      op.next_op = op2;
      env.ta_push(op);
      env.wait_ta();
      if (op.done) env.error("smoke: replaced read was answered");
      if (!op2.done) env.error("smoke: replacing request not answered");
    end

    // Bucket reads under full-rate lookups: the stall protocol.
    for (int i = 0; i < 20; i++) read_random();
    require(env.n_stalls > 0, "no o_ta_stall seen under full-rate lookups");
    require(env.n_reads_full > 0, "no read waited behind lookups");
    require(env.n_replaced == 4, "replacement cases not all run");

    // Short random phase: writes and reads under lookups, with hardware learning on (the
    // learn engine writes the misses of source keys drawn at random).
    env.focus.delete();
    env.focus_pct = 0;
    cfg_write(1, 0, 0);
    for (int i = 0; i < 150; i++) begin
      int unsigned tbl;
      int unsigned idx;
      em_key_t kk;
      kk = (env.pool.size() > 0 && $urandom_range(0, 1)) ?
          env.pool[$urandom_range(0, env.pool.size()-1)] : env.rand_key();
      if (!place(kk, tbl, idx)) rand_loc(tbl, idx);
      if ($urandom_range(0, 1) == 0) void'(ta_read(tbl, idx));
      else void'(ta_write(tbl, idx, mk_entry(kk)));
      env.ticks($urandom_range(0, 3));
      if ($urandom_range(0, 3) == 0) env.wait_ta();
    end
    env.wait_ta();
    cfg_write(0, 0, 0);
    env.ticks(40);
    require(env.n_mnt_writes > 0, "no learn-engine write");
    require(env.n_hit_where[0][0] > 0 && env.n_hit_where[0][1] > 0 && env.n_hit_where[0][2] > 0,
            "destination hits not seen in all three tables");
    require(env.n_hit_where[1][0] > 0 && env.n_hit_where[1][1] > 0 && env.n_hit_where[1][2] > 0,
            "source hits not seen in all three tables");
  endtask
endclass : ita_em_test_smoke
