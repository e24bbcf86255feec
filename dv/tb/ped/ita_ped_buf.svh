// ita_ped_buf: a frame as the buffer manager model holds it: its bytes and its cell chain,
// shared by every copy of a multicast frame (copies left counts the walks still to come).
// Its header shape (tags, MPLS labels, IP version) is written into the bytes and gives the
// parse result's presence bits and offsets that every copy's descriptor carries; the other
// bytes are random.
class ita_ped_buf;
  int unsigned  id;
  int unsigned  len;
  byte unsigned data        [];
  cell_ptr_t    cells       [$ ];
  bit           mcast;
  int unsigned  copies_left;
  hdr_vec_t     present;
  hdr_offsets_t off;

  function new(int unsigned id, int unsigned len);
    this.id  = id;
    this.len = len;
    data     = new[len];
    foreach (data[i]) data[i] = 8'($urandom);
    present          = '0;
    off              = hdr_offsets_t'($bits(hdr_offsets_t)'({$urandom, $urandom, $urandom}));
    present[HDR_ETH] = 1'b1;
  endfunction

  local function void put16(int unsigned o, logic [15:0] v);
    data[o]   = v[15:8];
    data[o+1] = v[7:0];
  endfunction

  // A random header shape: 0 to 2 tags, 0 to 2 labels, IPv4, IPv6 or another EtherType.
  function void random_shape();
    int unsigned nt, nl, l3, o;
    nt = $urandom_range(0, 2);
    nl = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 2) : 0;
    l3 = $urandom_range(0, 4);  // 0, 1: IPv4; 2, 3: IPv6; 4: other
    o  = 12;
    if (nt >= 1) begin
      put16(o, ($urandom_range(0, 1) == 0) ? 16'h8100 : 16'h88A8);
      present[HDR_VLAN0] = 1'b1;
      off.vlan0 = 8'(o + 2);
      o += 4;
    end
    if (nt == 2) begin
      put16(o, 16'h8100);
      present[HDR_VLAN1] = 1'b1;
      off.vlan1 = 8'(o + 2);
      o += 4;
    end
    if (nl > 0) begin
      put16(o, 16'h8847);
      o += 2;
      for (int unsigned i = 0; i < nl; i++) begin
        data[o+2] = {data[o+2][7:1], (i + 1 == nl)};  // S bit on the bottom label
        if (i == 0) begin
          present[HDR_MPLS0] = 1'b1;
          off.mpls0 = 8'(o);
        end else begin
          present[HDR_MPLS1] = 1'b1;
          off.mpls1 = 8'(o);
        end
        o += 4;
      end
      if (l3 <= 3) data[o] = (l3 <= 1) ? 8'h45 : 8'h60;
    end else begin
      put16(o, (l3 <= 1) ? 16'h0800 : ((l3 <= 3) ? 16'h86DD : 16'h88B5));
      o += 2;
      if (l3 <= 3) data[o] = (l3 <= 1) ? 8'h45 : 8'h60;
    end
    if (l3 <= 1) begin
      present[HDR_IPV4] = 1'b1;
      off.l3 = 8'(o);
    end else if (l3 <= 3) begin
      present[HDR_IPV6] = 1'b1;
      off.l3 = 8'(o);
    end
  endfunction

  function int unsigned ncells();
    return (len + CELL_B - 1) / CELL_B;
  endfunction
endclass : ita_ped_buf
