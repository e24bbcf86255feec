// ita_lpm_test_capacity: a random route set of the chapter's route mix filled to the
// configuration's prefix counts (IPv4 with /0 and host routes, IPv6 with /0 and /64, the MPLS
// labels), loaded family by family through the route programmer while one key per cycle is
// looked up (every answer checked against the model, the old set's or the new one's around
// each family's root commit); then every prefix's boundary keys (first and last address
// inside, one below and one above), random keys of every family and of the reserved family,
// table-access reads of roots and entries and of the pool sizes against the chapter's table.
class ita_lpm_test_capacity extends ita_lpm_test_base;
  function new(ita_lpm_env e);
    super.new(e);
  endfunction

  task run();
    ita_lpm_model m;
    bit [127:0] r;
    start();
    m = route_mix(1);
    load(m);
    measure_set("loaded");
    if (env.cur_m.count(0) != env.p4 || env.cur_m.count(1) != env.p6)
      env.err($sformatf(
              "route set holds %0d IPv4 and %0d IPv6 prefixes, not %0d and %0d",
              env.cur_m.count(
                  0
              ),
              env.cur_m.count(
                  1
              ),
              env.p4,
              env.p6
              ));
    boundary_lookups();
    env.ticks(4000);
    readback(300);
    for (int k = 0; k < N_LEVELS; k++) begin
      env.rd(8'h22, 20'(k + 1), r);
      if (r[15:0] != 16'(env.prog.n_nodes[k]) || r[23:16] != 8'd8)
        env.err($sformatf(
                "status pool of level %0d reads %0d stride %0d, chapter %0d stride 8",
                k,
                r[15:0],
                r[23:16],
                env.prog.n_nodes[k]
                ));
    end
    stop();
  endtask
endclass : ita_lpm_test_capacity
