// ita_prs_corpus: reader of the scapy-built parser corpus (tests/cases/prs_corpus.txt; the
// record format is described in the corpus generator). Each record becomes an ita_frame
// (stack_name = the record's name, id = its index) whose exp is an ita_mdl_parser holding
// the corpus's expected result and care masks (scapy's dissection and the generator's rules,
// not this environment's model). The header lists of exp are left empty.
class ita_prs_corpus;
  static function int unsigned hexval(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return 16;
  endfunction

  // Read every record; returns 0 (and a message) on a missing file or an unparsed line.
  static function bit read(string path, ref ita_frame frames[$], output string msg);
    int                   fd;
    string                line;
    ita_frame             f;
    byte unsigned         acc      [$];
    int unsigned          idx;
    int unsigned          len;
    string                nm;
    int                   n;
    int unsigned          total;
    logic         [ 11:0] present;
    logic         [  7:0] o        [9];
    logic         [  3:0] stop;
    logic         [ 47:0] da;
    logic         [ 47:0] sa;
    logic         [ 15:0] et;
    logic         [ 15:0] t0;
    logic         [ 15:0] t1;
    logic         [ 31:0] m0;
    logic         [ 31:0] m1;
    logic         [127:0] src;
    logic         [127:0] dst;
    logic         [  7:0] proto;
    logic         [  7:0] ttl;
    logic         [  7:0] dscp;
    logic         [  3:0] ecn;
    logic         [ 15:0] sp;
    logic         [ 15:0] dp;
    logic         [  7:0] flags;
    logic         [  3:0] mal;
    logic         [  3:0] cause;
    logic         [  3:0] frag;
    logic         [ 11:0] pcare;
    logic         [ 31:0] fcare;
    int unsigned          lineno;
    bit                   seen_end;
    bit                   bad;
    msg = "";
    bad = 0;
    seen_end = 0;
    lineno = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      msg = {"cannot open ", path};
      return 0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      lineno++;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      case (line[0])
        "F": begin
          n = $sscanf(line, "F %d %d %s", idx, len, nm);
          if (n != 3) bad = 1;
          else begin
            f = new();
            f.stack_name = nm;
            f.id = idx;
            f.exp = new();
          end
          acc.delete();
        end
        "D": begin
          if (f == null) bad = 1;
          for (int i = 2; i + 1 < line.len(); i += 2) begin
            int unsigned hi = hexval(line[i]);
            int unsigned lo = hexval(line[i+1]);
            if (hi > 15 || lo > 15) begin
              msg = $sformatf("line %0d: bad hex", lineno);
              $fclose(fd);
              return 0;
            end
            acc.push_back(8'(hi * 16 + lo));
          end
        end
        "P": begin
          n = $sscanf(
              line,
              "P %h %h %h %h %h %h %h %h %h %h %h",
              present,
              o[0],
              o[1],
              o[2],
              o[3],
              o[4],
              o[5],
              o[6],
              o[7],
              o[8],
              stop
          );
          if (n != 11 || f == null) bad = 1;
          else begin
            f.exp.r.present = present;
            f.exp.r.off = {o[0], o[1], o[2], o[3], o[4], o[5], o[6], o[7], o[8]};
            f.exp.r.parse_stop = stop[0];
          end
        end
        "L": begin
          n = $sscanf(line, "L %h %h %h %h %h %h %h", da, sa, et, t0, t1, m0, m1);
          if (n != 7 || f == null) bad = 1;
          else begin
            f.exp.r.mac_da = da;
            f.exp.r.mac_sa = sa;
            f.exp.r.ethertype = et;
            f.exp.r.vlan0_tci = t0;
            f.exp.r.vlan1_tci = t1;
            f.exp.r.mpls0 = m0;
            f.exp.r.mpls1 = m1;
          end
        end
        "I": begin
          n = $sscanf(
              line,
              "I %h %h %h %h %h %h %h %h %h %h %h %h",
              src,
              dst,
              proto,
              ttl,
              dscp,
              ecn,
              sp,
              dp,
              flags,
              mal,
              cause,
              frag
          );
          if (n != 12 || f == null) bad = 1;
          else begin
            f.exp.r.ip_src = src;
            f.exp.r.ip_dst = dst;
            f.exp.r.ip_proto = proto;
            f.exp.r.ttl = ttl;
            f.exp.r.dscp = dscp[5:0];
            f.exp.r.ecn = ecn[1:0];
            f.exp.r.l4_sport = sp;
            f.exp.r.l4_dport = dp;
            f.exp.r.tcp_flags = flags;
            f.exp.r.malformed = mal[0];
            f.exp.r.mal_cause = malformed_e'(cause[2:0]);
            f.exp.r.fragmented = frag[0];
          end
        end
        "C": begin
          n = $sscanf(line, "C %h %h", pcare, fcare);
          if (n != 2 || f == null) bad = 1;
          else begin
            f.exp.present_care = pcare;
            f.exp.field_care   = fcare[ita_mdl_parser::NUM_FIELDS-1:0];
          end
        end
        "E": begin
          if (f == null || acc.size() != len) begin
            msg = $sformatf("line %0d: record without frame or with %0d bytes", lineno, acc.size());
            $fclose(fd);
            return 0;
          end
          f.data = acc;
          frames.push_back(f);
          f = null;
          continue;
        end
        "Z": begin
          n = $sscanf(line, "Z %d", total);
          seen_end = (n == 1);
          continue;
        end
        default: bad = 1;
      endcase
      if (bad) begin
        msg = $sformatf("line %0d: unparsed: %s", lineno, line.substr(0, 40));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    if (!seen_end || total != frames.size()) begin
      msg = $sformatf("corpus incomplete: %0d frames read, end line %0d", frames.size(), seen_end);
      return 0;
    end
    return 1;
  endfunction
endclass : ita_prs_corpus
