// ita_ped_test_corpus: the editor against the scapy corpus (tests/cases/ped_corpus.txt, or
// +corpus=FILE; the record format is in the corpus generator's header). Every record's input
// frame, with its descriptor's presence bits, offsets and rewrite instruction and its next
// hop's rewrite half (loaded through the table access in batches of the entries the bench
// uses), goes to a MAC port (record i to port i mod ports, the ports interleaving, frames back
// to back) and must leave as the record's expected frame, which scapy built with its own
// checksums. Then the length sweep: every frame length from 60 to the configuration's largest
// frame (+len_step=N takes every N-th above 60 + 4 core words; 1 by default), each with one
// record's header (record (length - 60) mod records) and a generated payload; expected: the
// record's expected header part (its first hdr_len + delta bytes) and the generated payload.
// Every expected frame is also compared with the bench's own editor model
// (ita_ped_edit_model): a difference is an error of the model or of the corpus.
class ita_ped_test_corpus extends ita_ped_test_base;
  typedef struct {
    string        name;
    byte unsigned fin[];
    byte unsigned fout[];
    hdr_vec_t     present;
    hdr_offsets_t off;
    rewrite_t     rw;
    logic [96:0]  h0;
    logic [69:0]  h1;
    int unsigned  hdr_len;
  } rec_t;

  rec_t recs[$];
  logic [47:0] rmac;
  int unsigned len_step = 1;
  int unsigned n_model_cmp = 0;
  int unsigned n_model_diff = 0;
  int unsigned n_swept = 0;

  function new(ita_ped_env env, int unsigned n_frames);
    super.new("corpus", env, n_frames);
    if (!$value$plusargs("len_step=%d", len_step)) len_step = 1;
  endfunction

  static function int hexval(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Hex bytes of a D or Y line (after its two-character prefix) appended to q.
  function bit hexbytes(string line, ref byte unsigned q[$]);
    int h, l;
    for (int i = 2; i + 1 < line.len(); i += 2) begin
      if (line[i] == "\n") break;
      h = hexval(line[i]);
      l = hexval(line[i+1]);
      if (h < 0 || l < 0) return 0;
      q.push_back(byte'(h * 16 + l));
    end
    return 1;
  endfunction

  function bit read(string path, output string msg);
    int fd, n, idx, len, z, xlen;
    string line, nm;
    rec_t r;
    byte unsigned din[$], dout[$];
    logic [31:0] a[8];
    bit in_rec;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      msg = {"cannot open ", path};
      return 0;
    end
    z = -1;
    in_rec = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      case (line[0])
        "F": begin
          n = $sscanf(line, "F %d %d %s", idx, len, nm);
          if (n != 3 || in_rec) begin
            msg = {"bad F line: ", line};
            return 0;
          end
          r.name = nm;
          r.hdr_len = 0;
          r.rw = '0;
          r.h0 = '0;
          r.h1 = '0;
          r.present = '0;
          r.off = '0;
          din.delete();
          dout.delete();
          in_rec = 1;
        end
        "D":
        if (!hexbytes(line, din)) begin
          msg = {"bad D line: ", line};
          return 0;
        end
        "Y":
        if (!hexbytes(line, dout)) begin
          msg = {"bad Y line: ", line};
          return 0;
        end
        "P": begin
          n = $sscanf(line, "P %h %h %h %h %h %h", a[0], a[1], a[2], a[3], a[4], a[5]);
          if (n != 6) begin
            msg = {"bad P line: ", line};
            return 0;
          end
          r.present   = hdr_vec_t'(a[0]);
          r.off       = '0;
          r.off.vlan0 = 8'(a[1]);
          r.off.vlan1 = 8'(a[2]);
          r.off.mpls0 = 8'(a[3]);
          r.off.mpls1 = 8'(a[4]);
          r.off.l3    = 8'(a[5]);
        end
        "R": begin
          n = $sscanf(line, "R %h %h %h %h %h %h %h", a[0], a[1], a[2], a[3], a[4], a[5], a[6]);
          if (n != 7) begin
            msg = {"bad R line: ", line};
            return 0;
          end
          r.rw           = '0;
          r.rw.routed    = a[0][0];
          r.rw.nhop      = nhop_t'(a[1]);
          r.rw.vlan_op   = vlan_op_e'(a[2][1:0]);
          r.rw.vlan_vid  = vid_t'(a[3]);
          r.rw.vlan_pcp  = a[4][2:0];
          r.rw.vlan1_op  = vlan_op_e'(a[5][1:0]);
          r.rw.vlan1_vid = vid_t'(a[6]);
        end
        "N": begin
          n = $sscanf(line, "N %h %h", r.h0, r.h1);
          if (n != 2) begin
            msg = {"bad N line: ", line};
            return 0;
          end
        end
        "M": begin
          n = $sscanf(line, "M %h", rmac);
          if (n != 1) begin
            msg = {"bad M line: ", line};
            return 0;
          end
        end
        "H": begin
          n = $sscanf(line, "H %d", r.hdr_len);
          if (n != 1) begin
            msg = {"bad H line: ", line};
            return 0;
          end
        end
        "X": begin
          n = $sscanf(line, "X %d", xlen);
          if (n != 1) begin
            msg = {"bad X line: ", line};
            return 0;
          end
        end
        "E": begin
          if (!in_rec || din.size() != len || dout.size() != xlen) begin
            msg = $sformatf(
                "record %0d (%s): %0d input bytes for length %0d, %0d expected bytes",
                idx,
                r.name,
                din.size(),
                len,
                dout.size()
            );
            return 0;
          end
          r.fin  = new[din.size()];
          r.fout = new[dout.size()];
          foreach (din[i]) r.fin[i] = din[i];
          foreach (dout[i]) r.fout[i] = dout[i];
          recs.push_back(r);
          in_rec = 0;
        end
        "Z": begin
          n = $sscanf(line, "Z %d", z);
        end
        default: begin
          msg = {"unparsed line: ", line};
          return 0;
        end
      endcase
    end
    $fclose(fd);
    if (z < 0 || z != recs.size() || in_rec) begin
      msg =
          $sformatf("corpus ends without its Z line or with %0d records for Z %0d", recs.size(), z);
      return 0;
    end
    return 1;
  endfunction

  // One frame of record r with input bytes fin and expected bytes fexp to port p, next hop nh.
  task send_rec(int unsigned ri, byte unsigned fin[], byte unsigned fexp[], int unsigned p,
                int unsigned nh);
    rec_t         r;
    ita_ped_buf   b;
    ita_ped_frame f;
    ita_ped_nh    e;
    byte unsigned m  [$];
    int           dm;
    int unsigned  j;
    r = recs[ri];
    b = new(next_id, fin.size());
    foreach (fin[i]) b.data[i] = fin[i];
    b.present = r.present;
    b.off = r.off;
    b.mcast = 0;
    b.copies_left = 1;
    while (!env.bm.place(b)) @(posedge env.vif.clk);
    f = new(next_id++, p, $urandom_range(0, CFG.NQUEUES - 1), b);
    f.placed();
    f.pkt.rw = r.rw;
    f.pkt.rw.nhop = nhop_t'(nh);
    f.exp_fixed = 1;
    foreach (fexp[i]) f.fixed[i] = fexp[i];
    // The bench's model on the same input
    e = new();
    e.h0 = r.h0;
    e.h1 = r.h1;
    dm = ita_ped_edit_model::edit(b.data, r.present, r.off, f.pkt.rw, e, rmac, m);
    n_model_cmp++;
    if (m.size() != fexp.size() || m != f.fixed) begin
      n_model_diff++;
      j = 0;
      while (j < m.size() && j < fexp.size() && m[j] == fexp[j]) j++;
      error($sformatf(
            "%s (%0d B): the bench's editor model differs from the corpus at byte %0d %s",
            r.name,
            fin.size(),
            j,
            $sformatf(
                "(%02h, corpus %02h; %0d and %0d bytes)", m[j], fexp[j], m.size(), fexp.size()
            )
            ));
    end
    env.sched.pend[p].push_back(f);
    while (env.sched.pending() >= max_pend) @(posedge env.vif.clk);
  endtask

  // Load the next-hop entries of records [base, base + n) into entries 0 .. n - 1.
  task load_batch(int unsigned base, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      env.ta.preload_d[2*i]   = TA_DATA_W'(recs[base+i].h0);
      env.ta.preload_d[2*i+1] = TA_DATA_W'(recs[base+i].h1);
      env.ta.preload_q.push_back(2 * i);
      env.ta.preload_q.push_back(2 * i + 1);
    end
    while (env.ta.preload_q.size() != 0 || env.ta.t_req >= 0) @(posedge env.vif.clk);
  endtask

  task body();
    string path, msg;
    int unsigned nb, k;
    byte unsigned fexp[];
    if (!$value$plusargs("corpus=%s", path)) path = "tests/cases/ped_corpus.txt";
    if (!read(path, msg)) begin
      error({"corpus: ", msg});
      return;
    end
    $display("CORPUS %s: %0d records", path, recs.size());
    env.vif.router_mac = rmac;
    env.ta.wr_lo = CFG.NHOPS;  // no random writes: the entries are the records'
    macs(100, 0);
    env.sched.rsp_pct = 100;
    nb = env.ta.nh_used;
    // Every record as built
    for (int unsigned base = 0; base < recs.size(); base += nb) begin
      int unsigned n;
      n = (recs.size() - base < nb) ? recs.size() - base : nb;
      env.drain();
      load_batch(base, n);
      for (int unsigned i = 0; i < n; i++) begin
        send_rec(base + i, recs[base+i].fin, recs[base+i].fout, (base + i) % NM, i);
      end
    end
    // Length sweep
    k = 0;
    for (int unsigned base = 0; base < recs.size(); base += nb) begin
      int unsigned n;
      n = (recs.size() - base < nb) ? recs.size() - base : nb;
      env.drain();
      load_batch(base, n);
      for (int unsigned len = 60; len <= CFG.MAX_FRAME_B; len++) begin
        int unsigned ri;
        byte unsigned fin[];
        int delta;
        if (len > 60 + 4 * CB && len != CFG.MAX_FRAME_B && (len - 60) % len_step != 0) continue;
        ri = (len - 60) % recs.size();
        if (ri < base || ri >= base + n) continue;
        delta = int'(recs[ri].fout.size()) - int'(recs[ri].fin.size());
        fin   = new[len];
        fexp  = new[int'(len) + delta];
        foreach (fin[i]) begin
          if (i < recs[ri].hdr_len) fin[i] = recs[ri].fin[i];
          else fin[i] = 8'($urandom);
        end
        foreach (fexp[i]) begin
          if (i < int'(recs[ri].hdr_len) + delta) fexp[i] = recs[ri].fout[i];
          else fexp[i] = fin[i-delta];
        end
        send_rec(ri, fin, fexp, k % NM, ri - base);
        k++;
        n_swept++;
      end
    end
  endtask

  virtual function void check_goals();
    $display("CORPUS %0d records, %0d swept frames, model compared on %0d, %0d differences",
             recs.size(), n_swept, n_model_cmp, n_model_diff);
    require(recs.size() > 0 && env.sb.n_rx == recs.size() + n_swept,
            "every corpus frame and swept frame received");
    require(env.sb.delta_seen.exists(-12) && env.sb.delta_seen.exists(16),
            "length changes -12 and +16");
  endfunction
endclass : ita_ped_test_corpus
