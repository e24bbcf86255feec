// ita_coverage: functional coverage of the top-level tests (Verilator --coverage-user; the
// figures are read from the coverage data file, get_coverage() is not available).
//
//   cg_stack : header stack (VLAN tags, MPLS labels, L3, extension headers, L4) crossed with
//              the start lane of the frame on the core bus at the parser input
//   cg_drop  : drop reason of every dropped frame, with its drop class
//   cg_queue : egress port and queue of every delivered frame, with its size class
class ita_coverage;
  int unsigned n_vlan;
  int unsigned n_mpls;
  int unsigned l3;
  int unsigned n_ext;
  int unsigned l4;
  int unsigned lane;
  int unsigned reason;
  int unsigned dclass;
  int unsigned port;
  int unsigned queue_i;
  int unsigned size_cls;

  covergroup cg_stack;
    cp_vlan: coverpoint n_vlan {bins v[] = {[0 : 2]};}
    cp_mpls: coverpoint n_mpls {bins m[] = {[0 : 2]};}
    cp_l3: coverpoint l3 {bins none = {0}; bins ipv4 = {1}; bins ipv6 = {2};}
    cp_ext: coverpoint n_ext {bins e[] = {[0 : 2]};}
    cp_l4: coverpoint l4 {bins none = {0}; bins tcp = {1}; bins udp = {2};}
    cp_lane: coverpoint lane {bins l[] = {[0 : 7]};}
    x_l2: cross cp_vlan, cp_mpls, cp_lane;
    x_l3: cross cp_l3, cp_ext, cp_l4;
    x_lane: cross cp_l3, cp_lane;
  endgroup

  covergroup cg_drop;
    cp_reason: coverpoint reason {bins r[] = {[1 : 21]};}
    cp_class: coverpoint dclass {bins ing = {1}; bins core = {2};}
  endgroup

  covergroup cg_queue;
    cp_port: coverpoint port {bins p[] = {[0 : 8]};}
    cp_queue: coverpoint queue_i {bins q[] = {[0 : 7]};}
    cp_size: coverpoint size_cls {
      bins sz_min = {0}; bins sz_small = {1}; bins sz_medium = {2}; bins sz_large = {3};
    }
    x_pq: cross cp_port, cp_queue;
  endgroup

  function new();
    cg_stack = new();
    cg_drop  = new();
    cg_queue = new();
  endfunction

  // stack_code as ita_hdr_stack::stack_code() encodes it.
  function void sample_stack(int unsigned stack_code, int unsigned start_lane);
    int unsigned c;
    c      = stack_code;
    n_vlan = c % 3;
    c      = c / 3;
    n_mpls = c % 3;
    c      = c / 3;
    l3     = c % 3;
    c      = c / 3;
    n_ext  = c % 3;
    c      = c / 3;
    l4     = c % 3;
    lane   = start_lane;
    cg_stack.sample();
  endfunction

  function void sample_drop(ita_mdl_expect x);
    reason = x.reason;
    dclass = x.drop_class;
    cg_drop.sample();
  endfunction

  function void sample_queue(ita_mdl_expect x, bit delivered);
    int unsigned n;
    if (!delivered) return;
    port     = x.dst_port;
    queue_i  = x.dst_queue;
    n        = x.frm.data.size();
    size_cls = (n <= 64) ? 0 : (n <= 128) ? 1 : (n <= 1518) ? 2 : 3;
    cg_queue.sample();
  endfunction
endclass : ita_coverage
