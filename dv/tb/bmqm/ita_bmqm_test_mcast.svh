// ita_bmqm_test_mcast: the random test's phases with multicast kinds mixed in (plusarg
// +mc_pct, 50 % by default, except in the last 60 frames of every phase): groups of random lists
// and lengths (the ingress port in the list with excl_src set and clear, a group whose every
// candidate is excluded, ports that do not exist), mirror and copy-to-CPU copies of groups
// and of forwarded frames, error marks on multicast frames. Every copy is checked by the
// scoreboard against the model of the replicator chapter (its own descriptor, the shared
// cells read back byte for byte, its rewrite fields, per destination queue in frame order,
// its events), every dereference is driven by the dispatcher model; at the end the
// replicator's counts (TBL_MCR_STATUS) are compared with the model's and the leak check reads
// the reference state (TBL_BM_ADM).
class ita_bmqm_test_mcast extends ita_bmqm_test_random;
  // Frames at the end of every phase without multicast kinds
  localparam int unsigned MC_FREE_TAIL = 60;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new(env, n_frames);
    name = "mcast";
    if (mc_pct == 0) mc_pct = 50;
  endfunction

  task body();
    ita_bmqm_ta_item it;
    super.body();
    // Every copy decided: the replicator's counts since reset against the model's.
    it = new(TBL_MCR_STATUS, 0);
    env.ta_access(it);
    $display("MCR STATUS frames %0d copy requests %0d all-excluded %0d; model %0d %0d %0d",
             it.rdata[47:16], it.rdata[79:48], it.rdata[111:80], env.sb.n_mc_frames,
             env.sb.n_copy_enq + env.sb.n_mc_qdrop, env.sb.n_exp_empty);
    if (it.err || (int'(it.rdata[47:16]) != int'(env.sb.n_mc_frames)) ||
        (int'(it.rdata[79:48]) != int'(env.sb.n_copy_enq + env.sb.n_mc_qdrop)) ||
        (int'(it.rdata[111:80]) != int'(env.sb.n_exp_empty))) begin
      error("TBL_MCR_STATUS counts differ from the model");
    end
  endtask

  // The last MC_FREE_TAIL frames of every phase are not made multicast kinds: the random
  // test's descriptor-to-enqueue measurement needs an enqueue stage free of copies, and the
  // phases take the kinds of descriptor delays in turn, so every kind (the long delays that
  // the measurement needs included) gets such a window, however long the run's cycles are.
  virtual function int unsigned mc_pct_for(int unsigned id);
    if ((id >= ph_first) && (id - ph_first + MC_FREE_TAIL >= ph_n)) return 0;
    return mc_pct;
  endfunction

  virtual function void check_goals();
    super.check_goals();
    require(env.sb.n_exp_list > 0 && env.sb.n_copy_enq > 0, "list copies enqueued");
    require(env.sb.n_exp_uni > 0, "unicast copies of forwarded frames with mirror or CPU copy");
    require(env.sb.n_exp_mir > 0 && env.sb.n_exp_cpu > 0, "mirror and copy-to-CPU copies");
    require(env.sb.n_excl_src > 0 && env.sb.n_src_kept > 0,
            "ingress port in the list with excl_src set (excluded) and clear (kept)");
    require(env.sb.n_exp_empty > 0, "frames whose every candidate is excluded");
    require(env.sb.n_excl_port > 0, "list entries of ports that do not exist");
    require(env.sb.n_err_mc > 0, "error marks on multicast frames of two or more cells");
    require(env.sb.n_copy_read == env.disp.n_deref && env.sb.n_copy_read > 0,
            "every copy read to its end with one dereference");
    if (CFG.NPDS < CFG.NCELLS) begin
      require(env.sb.n_mc_drop[int'(DROP_NO_DESCRIPTOR)] > 0,
              "copies dropped for want of a packet descriptor");
    end
  endfunction
endclass : ita_bmqm_test_mcast
