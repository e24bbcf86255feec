// ita_coverage: functional coverage of the top-level tests (Verilator --coverage-user; the
// figures are read from the coverage data file, get_coverage() is not available).
//
//   cg_stack : header stack (VLAN tags, MPLS labels, L3, extension headers, L4) crossed with
//              the start lane of the frame on the core bus at the parser input
//   cg_drop  : drop reason of every dropped frame, with its drop class
//   cg_queue : egress port and queue of every delivered frame, with its size class
//   cg_coll  : cycles with a same-type header collision in the parser, by stage, crossed with
//              egress back-pressure from a MAC and with back-pressure from the buffer manager
//   cg_tbl   : frames whose lookups ran while their destination entry was written: offset of
//              the write's execution cycle from the lookup's cycle (the exact-match chapter's
//              rule: offsets 0 to 2 are seen by the lookup, 3 and later are not), by the kind
//              of the write
//   cg_reset : resets of one domain under traffic, by domain, and whether frames were taken
//   cg_irq   : interrupt event bits set by their events (not by IRQ_SET), masked or not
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
  int unsigned coll_stage;
  bit coll_eg_bp;
  bit coll_bm_bp;
  int tbl_offset;
  int unsigned tbl_kind;
  int unsigned rst_kind;
  bit rst_took;
  int unsigned irq_bit;
  bit irq_masked;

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

  covergroup cg_coll;
    cp_stage: coverpoint coll_stage {bins s[] = {[0 : 8]};}
    cp_eg_bp: coverpoint coll_eg_bp {bins no = {0}; bins yes = {1};}
    cp_bm_bp: coverpoint coll_bm_bp {bins no = {0}; bins yes = {1};}
    x_stage_eg_bp: cross cp_stage, cp_eg_bp;
  endgroup

  covergroup cg_tbl;
    cp_offset: coverpoint tbl_offset {
      bins earlier = {[-8 : -1]};
      bins same = {0};
      bins seen_after = {[1 : 2]};
      bins unseen_after = {[3 : 8]};
    }
    cp_kind: coverpoint tbl_kind {bins install = {0}; bins move = {1}; bins remove = {2};}
    x_offset_kind: cross cp_offset, cp_kind;
  endgroup

  covergroup cg_reset;
    cp_kind: coverpoint rst_kind {bins rx = {0}; bins tx = {1}; bins ctrl = {2}; bins core = {3};}
    cp_took: coverpoint rst_took {bins none = {0}; bins some = {1};}
    x_kind_took: cross cp_kind, cp_took;
  endgroup

  covergroup cg_irq;
    cp_bit: coverpoint irq_bit {bins b[] = {[0 : 7]};}
    cp_masked: coverpoint irq_masked {bins no = {0}; bins yes = {1};}
    x_bit_masked: cross cp_bit, cp_masked;
  endgroup

  function new();
    cg_stack = new();
    cg_drop  = new();
    cg_queue = new();
    cg_coll  = new();
    cg_tbl   = new();
    cg_reset = new();
    cg_irq   = new();
  endfunction

  function void sample_coll(int unsigned stage, bit eg_bp, bit bm_bp);
    coll_stage = stage;
    coll_eg_bp = eg_bp;
    coll_bm_bp = bm_bp;
    cg_coll.sample();
  endfunction

  // offset: execution cycle of the write minus the lookup's cycle; kind: 0 install, 1 move,
  // 2 remove.
  function void sample_tbl(int offset, int unsigned kind);
    tbl_offset = offset;
    tbl_kind   = kind;
    cg_tbl.sample();
  endfunction

  // kind: 0 receive, 1 transmit, 2 control, 3 core.
  function void sample_reset(int unsigned kind, bit took);
    rst_kind = kind;
    rst_took = took;
    cg_reset.sample();
  endfunction

  function void sample_irq(int unsigned b, bit masked);
    irq_bit    = b;
    irq_masked = masked;
    cg_irq.sample();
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

  function void sample_queue(ita_mdl_copy x, bit delivered);
    int unsigned n;
    if (!delivered) return;
    port     = x.port;
    queue_i  = x.queue;
    n        = x.exp_data.size();
    size_cls = (n <= 64) ? 0 : (n <= 128) ? 1 : (n <= 1518) ? 2 : 3;
    cg_queue.sample();
  endfunction
endclass : ita_coverage
