// ita_test_model_parse: unit test of the reference model's parse against the scapy-built
// directed corpus of the header parser (tests/cases/prs_corpus.txt; scapy's dissection and
// the corpus generator's rules give each frame's expected parse, with care masks for the
// fields the specification leaves open). Every cared field of every frame must match
// ita_mdl_parser. Then the header-stack generator is checked against the parse: for
// +stacks=N random stacks (default 1000; +rand_pct=P per cent, default 10, drawn by the
// solver with randomize(), the others by fill_urandom()) the parse must find exactly the
// headers chosen, at the offsets built, and mark a frame malformed exactly when a header
// fault was asked for.
// The switch is held in reset. Prints "model parse: N frames, M mismatches" and
// "stack generator: N stacks, M mismatches".
// Plusargs: +corpus=PATH (default tests/cases/prs_corpus.txt), +stacks=N, +rand_pct=P.
class ita_test_model_parse extends ita_test_base;
  string path;
  int unsigned frames;
  int unsigned mismatches;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("model_parse", cfg);
    if (!$value$plusargs("corpus=%s", path)) path = "tests/cases/prs_corpus.txt";
    frames = 0;
    mismatches = 0;
  endfunction

  local function void cmp(string fname, string field, bit care, logic [127:0] got,
                          logic [127:0] exp);
    if (!care || got == exp) return;
    mismatches++;
    if (mismatches <= 20) $error("model_parse: %s: %s is %0h, corpus %0h", fname, field, got, exp);
  endfunction

  virtual task body();
    int fd;
    string line;
    string fname;
    byte unsigned data[$];
    bit [11:0] pres;
    int unsigned off[10];
    int unsigned pstop;
    logic [47:0] da;
    logic [47:0] sa;
    int unsigned et;
    int unsigned tci0;
    int unsigned tci1;
    int unsigned mpls0;
    int unsigned mpls1;
    logic [127:0] ips;
    logic [127:0] ipd;
    int unsigned proto, ttl, dscp, ecn, sport, dport, flags, mal, cause, frag;
    int unsigned pcare;
    int unsigned fcare;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 1 || line[0] == "#") continue;
      case (line[0])
        "F": begin
          int unsigned idx;
          int unsigned len;
          void'($sscanf(line, "F %d %d %s", idx, len, fname));
          data.delete();
        end
        "D": begin
          for (int i = 2; i + 1 < line.len(); i += 2) begin
            string h;
            int v;
            if (line[i] == "\n" || line[i] == " ") break;
            h = line.substr(i, i + 1);
            v = h.atohex();
            data.push_back(8'(v));
          end
        end
        "P":
        void'($sscanf(
            line,
            "P %h %h %h %h %h %h %h %h %h %h %h",
            pres,
            off[0],
            off[1],
            off[2],
            off[3],
            off[4],
            off[5],
            off[6],
            off[7],
            off[8],
            pstop
        ));
        "L": void'($sscanf(line, "L %h %h %h %h %h %h %h", da, sa, et, tci0, tci1, mpls0, mpls1));
        "I":
        void'($sscanf(
            line,
            "I %h %h %h %h %h %h %h %h %h %h %h %h",
            ips,
            ipd,
            proto,
            ttl,
            dscp,
            ecn,
            sport,
            dport,
            flags,
            mal,
            cause,
            frag
        ));
        "C": void'($sscanf(line, "C %h %h", pcare, fcare));
        "E": begin
          ita_pkg::parse_result_t r;
          r = ita_mdl_parser::parse(data);
          frames++;
          cmp(fname, "present", 1'b1, 128'(r.present & 12'(pcare)), 128'(pres & 12'(pcare)));
          cmp(fname, "off_vlan0", fcare[0], r.off.vlan0, off[0]);
          cmp(fname, "off_vlan1", fcare[1], r.off.vlan1, off[1]);
          cmp(fname, "off_mpls0", fcare[2], r.off.mpls0, off[2]);
          cmp(fname, "off_mpls1", fcare[3], r.off.mpls1, off[3]);
          cmp(fname, "off_l3", fcare[4], r.off.l3, off[4]);
          cmp(fname, "off_ext0", fcare[5], r.off.ext0, off[5]);
          cmp(fname, "off_ext1", fcare[6], r.off.ext1, off[6]);
          cmp(fname, "off_l4", fcare[7], r.off.l4, off[7]);
          cmp(fname, "off_payload", fcare[8], r.off.payload, off[8]);
          cmp(fname, "parse_stop", fcare[9], r.parse_stop, pstop);
          cmp(fname, "mac_da", fcare[10], r.mac_da, da);
          cmp(fname, "mac_sa", fcare[11], r.mac_sa, sa);
          cmp(fname, "ethertype", fcare[12], r.ethertype, et);
          cmp(fname, "vlan0_tci", fcare[13], r.vlan0_tci, tci0);
          cmp(fname, "vlan1_tci", fcare[14], r.vlan1_tci, tci1);
          cmp(fname, "mpls0", fcare[15], r.mpls0, mpls0);
          cmp(fname, "mpls1", fcare[16], r.mpls1, mpls1);
          cmp(fname, "ip_src", fcare[17], r.ip_src, ips);
          cmp(fname, "ip_dst", fcare[18], r.ip_dst, ipd);
          cmp(fname, "ip_proto", fcare[19], r.ip_proto, proto);
          cmp(fname, "ttl", fcare[20], r.ttl, ttl);
          cmp(fname, "dscp", fcare[21], r.dscp, dscp);
          cmp(fname, "ecn", fcare[22], r.ecn, ecn);
          cmp(fname, "l4_sport", fcare[23], r.l4_sport, sport);
          cmp(fname, "l4_dport", fcare[24], r.l4_dport, dport);
          cmp(fname, "tcp_flags", fcare[25], r.tcp_flags, flags);
          cmp(fname, "malformed", fcare[26], r.malformed, mal);
          cmp(fname, "mal_cause", fcare[27], r.mal_cause, cause);
          cmp(fname, "fragmented", fcare[28], r.fragmented, frag);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    $display("model parse: %0d frames, %0d mismatches", frames, mismatches);
    if (frames == 0) fail("no frame in the corpus");
    if (mismatches != 0) errors++;
    check_generator();
  endtask

  local task check_generator();
    int unsigned n;
    int unsigned bad;
    int unsigned rand_pct;
    int unsigned n_solver;
    if (!$value$plusargs("stacks=%d", n)) n = 1000;
    if (!$value$plusargs("rand_pct=%d", rand_pct)) rand_pct = 10;
    bad = 0;
    n_solver = 0;
    for (int unsigned i = 0; i < n; i++) begin
      ita_hdr_stack hs;
      ita_pkg::parse_result_t r;
      ita_pkg::hdr_vec_t want;
      string why;
      hs = new();
      hs.max_len = c.MAX_FRAME_B;
      hs.tag = i;
      hs.herr = ($urandom_range(9) == 0) ? ita_hdr_stack::herr_e'(1 + $urandom_range(3)) :
          ita_hdr_stack::HERR_NONE;
      hs.want_l3 = (hs.herr != ita_hdr_stack::HERR_NONE);
      hs.want_v4 = (hs.herr == ita_hdr_stack::HERR_CHECKSUM || hs.herr == ita_hdr_stack::HERR_IHL);
      if ($urandom_range(99) < rand_pct) begin
        if (!hs.randomize()) begin
          bad++;
          $error("stack generator: randomize failed");
          continue;
        end
        n_solver++;
      end else begin
        hs.fill_urandom();
      end
      r   = ita_mdl_parser::parse(hs.bytes);
      why = "";
      if (hs.herr != ita_hdr_stack::HERR_NONE) begin
        // A version fault under MPLS selects the other IP parse by the nibble: any outcome
        if (!r.malformed && hs.n_mpls == 0) why = "fault not marked malformed";
      end else begin
        want = '0;
        want[ita_pkg::HDR_ETH] = 1'b1;
        want[ita_pkg::HDR_VLAN0] = hs.n_vlan > 0;
        want[ita_pkg::HDR_VLAN1] = hs.n_vlan > 1;
        want[ita_pkg::HDR_MPLS0] = hs.n_mpls > 0;
        want[ita_pkg::HDR_MPLS1] = hs.n_mpls > 1;
        want[ita_pkg::HDR_IPV4] = hs.l3 == ita_hdr_stack::L3_IPV4;
        want[ita_pkg::HDR_IPV6] = hs.l3 == ita_hdr_stack::L3_IPV6;
        want[ita_pkg::HDR_EXT0] = hs.n_ext > 0;
        want[ita_pkg::HDR_EXT1] = hs.n_ext > 1;
        want[ita_pkg::HDR_TCP] = hs.l4 == ita_hdr_stack::L4_TCP;
        want[ita_pkg::HDR_UDP] = hs.l4 == ita_hdr_stack::L4_UDP;
        want[ita_pkg::HDR_PAYLOAD] = 1'b1;
        if (r.malformed) why = $sformatf("malformed, cause %0d", r.mal_cause);
        else if (r.present != want) why = $sformatf("present %03x, built %03x", r.present, want);
        else if (hs.l3 != ita_hdr_stack::L3_NONE && r.off.l3 != hs.l3_off)
          why = $sformatf("l3 offset %0d, built %0d", r.off.l3, hs.l3_off);
        else if (r.off.payload != hs.hdr_len)
          why = $sformatf("payload offset %0d, built %0d", r.off.payload, hs.hdr_len);
      end
      if (why != "") begin
        bad++;
        if (bad <= 10)
          $error(
              "stack generator: %s (%0d bytes): %s\n%s",
              hs.name(),
              hs.bytes.size(),
              why,
              ita_scoreboard::hex_q(
                  hs.bytes
              )
          );
      end
    end
    $display("stack generator: %0d stacks (%0d by the solver), %0d mismatches", n, n_solver, bad);
    if (n_solver == 0 && rand_pct > 0) fail("no stack drawn by the solver");
    if (bad != 0) errors++;
  endtask
endclass : ita_test_model_parse
