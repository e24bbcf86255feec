#!/usr/bin/env python3
"""Directed parser corpus of Itasca-ESW, built with scapy.

Writes tests/cases/prs_corpus.txt: frames and the parse result the header parser must give for
each of them.  The parser testbench reads it with $fgets/$sscanf.

    python3 dv/corpus/gen_corpus.py --out tests/cases      write the corpus
    python3 dv/corpus/gen_corpus.py --out tests/cases --check
        generate twice in memory, fail unless both runs and the committed file are identical

Where the expected values come from
  * Header presence, header offsets, payload offset, MAC addresses, EtherType, VLAN TCIs, MPLS
    entries, IP addresses, protocol / final next header, TTL / hop limit, DSCP, ECN, L4 ports
    and TCP flags: from scapy's own dissection of the frame bytes (Ether(frame)), walked layer
    by layer, cut at the parser's limits of the specification (two VLAN tags, two MPLS labels,
    two IPv6 extension headers, a 256-byte parse window).
  * Malformed flag and cause, IPv4 header checksum, truncation, fragmentation and parse_stop:
    from the rules below, applied by this generator to the raw bytes (function rules()).  The
    two views are compared field by field; the generator stops on any difference.

Parser rules (the specification: the header parser chapter, "Header rules"; the parse
result of "Interfaces between units"; the package's interface types)
  * Ethernet at byte 0; TPID 0x8100 or 0x88A8 gives the outer tag, then TPID 0x8100 the inner
    tag.  An inner TPID 0x88A8 ends the chain as an unknown EtherType (payload after the
    outer tag); a tag after the inner tag sets parse_stop.  The EtherType is the one after
    the tags (for MPLS 0x8847 or 0x8848).
  * EtherType 0x8847 / 0x8848: MPLS, at most two entries; a third sets parse_stop.  Below the
    bottom entry the first nibble selects IPv4 (4) or IPv6 (6), anything else ends the chain.
  * EtherType 0x0800 / 0x86DD: IPv4 / IPv6.
  * IPv4, in this order: version not 4 (MAL_VERSION, chain ends), IHL below 5 (MAL_IHL, chain
    ends), header past the frame (MAL_TRUNCATED, chain ends), total length below 4*IHL or
    past the frame (MAL_LENGTH, parsing goes on), header checksum (MAL_CHECKSUM, parsing goes
    on).  Fragmented: MF set or offset non-zero; a non-first fragment has no transport header.
  * IPv6: version not 6 (MAL_VERSION), header past the frame (MAL_TRUNCATED), 40 + payload
    length past the frame (MAL_LENGTH, parsing goes on).  Extension headers: hop-by-hop (0),
    routing (43) and destination options (60) of (length + 1) * 8 bytes, fragment (44, 8
    bytes, sets fragmented; a non-zero offset ends the chain), AH (51, (length + 2) * 4
    bytes).  A third one sets parse_stop.  ip_proto is the next-header value of the last IPv6
    header or extension header parsed.
  * TCP (6, data offset * 4 bytes, a data offset below 5 counts as 5) and UDP (17, 8 bytes);
    any other protocol ends the chain.
  * A header is present only when it is complete within the frame and the 256-byte parse
    window: a header that ends past the frame is MAL_TRUNCATED, one that ends past the window
    sets parse_stop without a malformed mark, and the chain ends there.
  * Malformed causes are reported in header order; the first one found is the cause.
  * HDR_PAYLOAD and the payload offset: the first byte after the last header, when the chain
    ended without parse_stop and without a malformed mark and that offset is below 256.

Fields that the specification leaves open are not compared ("care" masks below): presence,
offset and fields of an IP header with a wrong version or IHL, and the fragmented flag then or
when the IP header is cut; parse_stop, malformed and cause when one header ends past both the
frame and the window; parse_stop when the payload offset reaches byte 256; the fields of a
header that is not present.

File format (one record per frame, lines in this order, all numbers hexadecimal)
  # ...                               comment
  F <index> <length> <name>           index and length in decimal, name without spaces
  D <hex bytes>                       up to 64 frame bytes per line, byte 0 first, two digits
                                      a byte; as many D lines as the frame needs
  P <present> <off_vlan0> <off_vlan1> <off_mpls0> <off_mpls1> <off_l3> <off_ext0> <off_ext1>
    <off_l4> <off_payload> <parse_stop>
  L <mac_da> <mac_sa> <ethertype> <vlan0_tci> <vlan1_tci> <mpls0> <mpls1>
  I <ip_src> <ip_dst> <ip_proto> <ttl> <dscp> <ecn> <l4_sport> <l4_dport> <tcp_flags>
    <malformed> <mal_cause> <fragmented>
  C <present_care> <field_care>       bit i of present_care: presence bit i is compared;
                                      bit j of field_care: field j (FIELD_NAMES order) is compared
  E                                   end of the record
  The last line of the file is "Z <number of frames>".
The present vector uses the bit positions of the package's hdr_bit_e (ETH 0, VLAN0 1, VLAN1 2,
MPLS0 3, MPLS1 4, IPV4 5, IPV6 6, EXT0 7, EXT1 8, TCP 9, UDP 10, PAYLOAD 11) and mal_cause the
encoding of malformed_e (NONE 0, VERSION 1, IHL 2, LENGTH 3, TRUNCATED 4, CHECKSUM 5).

Editor corpus (tests/cases/ped_corpus.txt, its own seed; the prs corpus above is unchanged)
  Input frames and the edited frames the packet editor must send for them (the specification:
  the packet editor chapter, "Editor" and "Next-hop rewrite half").  Each input frame is built
  by scapy from a header list (0 to 2 VLAN tags, 0 to 2 MPLS labels, IPv4 / IPv6 with UDP or
  another EtherType, a payload); the edit rules of the chapter are applied to that list
  (function ped_edit(), the generator's own implementation), and scapy builds the expected
  output frame from the edited list, computing the IPv4 header checksum itself (the editor
  updates it incrementally; a full computation by scapy must give the same value).
  Record format (numbers hexadecimal unless said):
  F <index> <length> <name>           index and length in decimal
  D <hex bytes>                       input frame, up to 64 bytes a line
  P <present> <off_vlan0> <off_vlan1> <off_mpls0> <off_mpls1> <off_l3>
                                      the descriptor's presence vector and offsets
  R <routed> <nhop> <vlan_op> <vlan_vid> <vlan_pcp> <vlan1_op> <vlan1_vid>
                                      rewrite_t fields (vlan_op_e: 0 none 1 push 2 pop 3 rewrite)
  N <half0> <half1>                   the next hop's rewrite half, the two table-access words
                                      (half 0: 47:0 dmac, 95:48 smac, 96 smac_router; half 1:
                                      19:0 label0, 39:20 label1, 41:40 mpls_op, 42 push2,
                                      45:43 tc, 46 tc_set, 54:47 ttl, 55 ttl_set, 67:56 evid,
                                      68 evid_en, 69 evid_untag)
  H <hdr_len>                         decimal: input bytes the edit reads or changes; bytes
                                      from hdr_len on move unchanged by the length change
  X <length>                          decimal: length of the expected frame
  Y <hex bytes>                       expected output frame, up to 64 bytes a line
  E                                   end of the record
  The file has one "M <router_mac>" line (the ROUTER_MAC register) before the first record;
  the last line is "Z <number of records>".
"""

import argparse
import ipaddress
import os
import random
import sys
import tempfile

from scapy.all import (ARP, Dot1AD, Dot1Q, Dot3, Ether, ICMP, IP, IPOption, IPv6,
                       IPv6ExtHdrDestOpt, IPv6ExtHdrFragment, IPv6ExtHdrHopByHop,
                       IPv6ExtHdrRouting, LLC, NoPayload, PadN, Raw, TCP, UDP, bind_layers,
                       conf, split_layers)
from scapy.contrib.mpls import MPLS
from scapy.layers.ipsec import AH

SEED = 20240611
WINDOW = 256
MIN_FRAME = 60
GEN_CMD = "python3 dv/corpus/gen_corpus.py --out tests/cases"

# Presence bits (hdr_bit_e of the package).
ETH, VLAN0, VLAN1, MPLS0, MPLS1, IPV4, IPV6, EXT0, EXT1, TCPH, UDPH, PAYLOAD = range(12)
# Malformed causes (malformed_e of the package).
MAL_NONE, MAL_VERSION, MAL_IHL, MAL_LENGTH, MAL_TRUNCATED, MAL_CHECKSUM = range(6)

FIELD_NAMES = ["off_vlan0", "off_vlan1", "off_mpls0", "off_mpls1", "off_l3", "off_ext0",
               "off_ext1", "off_l4", "off_payload", "parse_stop", "mac_da", "mac_sa",
               "ethertype", "vlan0_tci", "vlan1_tci", "mpls0", "mpls1", "ip_src", "ip_dst",
               "ip_proto", "ttl", "dscp", "ecn", "l4_sport", "l4_dport", "tcp_flags",
               "malformed", "mal_cause", "fragmented"]
FIELD = {n: i for i, n in enumerate(FIELD_NAMES)}
OFF_OF_HDR = {VLAN0: "off_vlan0", VLAN1: "off_vlan1", MPLS0: "off_mpls0", MPLS1: "off_mpls1",
              IPV4: "off_l3", IPV6: "off_l3", EXT0: "off_ext0", EXT1: "off_ext1",
              TCPH: "off_l4", UDPH: "off_l4", PAYLOAD: "off_payload"}

EXT_TYPES = (0, 43, 44, 60, 51)
TPIDS = (0x8100, 0x88A8)
MPLS_TYPES = (0x8847, 0x8848)

# Bindings scapy lacks: MPLS multicast EtherType, MPLS behind tags, AH followed by L4 or by
# further extension headers. scapy binds AH next header 0 (IPPROTO_IP) to IPv4, where 0 after
# an IPv6 AH is a hop-by-hop header: that binding is replaced by next header 4.
conf.verb = 0
split_layers(AH, IP, nh=0)
bind_layers(AH, IP, nh=4)
for _l2 in (Ether, Dot1Q, Dot1AD):
    bind_layers(_l2, MPLS, type=0x8848)
    bind_layers(_l2, MPLS, type=0x8847)
bind_layers(AH, TCP, nh=6)
bind_layers(AH, UDP, nh=17)
bind_layers(AH, IPv6ExtHdrHopByHop, nh=0)
bind_layers(AH, IPv6ExtHdrRouting, nh=43)
bind_layers(AH, IPv6ExtHdrFragment, nh=44)
bind_layers(AH, IPv6ExtHdrDestOpt, nh=60)
bind_layers(AH, AH, nh=51)


class Expect:
    """Expected parse result and the masks of what is compared."""

    def __init__(self):
        self.present = 0
        self.f = {n: 0 for n in FIELD_NAMES}
        self.present_care = (1 << 12) - 1
        self.field_care = set(FIELD_NAMES)
        self.hdrs = []          # (presence bit, offset) in header order

    def add(self, bit, off):
        self.present |= 1 << bit
        self.hdrs.append((bit, off))
        if bit in OFF_OF_HDR:
            self.f[OFF_OF_HDR[bit]] = off

    def dont_care(self, *names):
        for n in names:
            self.field_care.discard(n)

    def dont_care_present(self, *bits):
        for b in bits:
            self.present_care &= ~(1 << b)

    def care_mask(self):
        m = 0
        for n in self.field_care:
            m |= 1 << FIELD[n]
        return m


def be(fr, i, n):
    return int.from_bytes(fr[i:i + n], "big")


def ipv4_sum_ok(hdr):
    s = 0
    for i in range(0, len(hdr), 2):
        s += (hdr[i] << 8) | hdr[i + 1]
    while s >> 16:
        s = (s & 0xFFFF) + (s >> 16)
    return s == 0xFFFF


def rules(fr):
    """The parser rules of the module docstring, applied to the bytes of one frame."""
    e = Expect()
    Rules(fr, e).run()
    return finalize(e)


class Rules:
    """One parse by the rules; e collects the expected values and the care masks."""

    def __init__(self, fr, e):
        self.fr = fr
        self.n = len(fr)
        self.e = e

    def mal(self, cause):
        if not self.e.f["malformed"]:
            self.e.f["malformed"] = 1
            self.e.f["mal_cause"] = cause

    def chain_end(self, o):
        """The chain ended normally after the header that ends at o."""
        e = self.e
        if e.f["malformed"] or e.f["parse_stop"]:
            return
        if o < WINDOW:
            e.add(PAYLOAD, o)
        else:
            # whether a payload offset at or past byte 256 sets parse_stop: not specified
            e.dont_care("parse_stop")

    def cut(self, o, sz_frame, sz_window):
        """True when the header of that size at o is not complete (the chain ends here)."""
        e = self.e
        pf = o + sz_frame > self.n
        pw = o + sz_window > WINDOW
        if pf and pw:
            # past the frame and past the window: which rule applies is not specified
            e.dont_care("parse_stop")
            if not e.f["malformed"]:
                e.dont_care("malformed", "mal_cause")
            return True
        if pf:
            self.mal(MAL_TRUNCATED)
            return True
        if pw:
            e.f["parse_stop"] = 1
            return True
        return False

    def l3_unknown(self, present_too):
        if present_too:
            self.e.dont_care_present(IPV4, IPV6)
        self.e.dont_care("fragmented")

    def run(self):
        fr, e = self.fr, self.e
        e.add(ETH, 0)
        e.f["mac_da"] = be(fr, 0, 6)
        e.f["mac_sa"] = be(fr, 6, 6)
        et = be(fr, 12, 2)
        o = 14
        if et in TPIDS:
            e.add(VLAN0, o)
            e.f["vlan0_tci"] = be(fr, o, 2)
            et = be(fr, o + 2, 2)
            o += 4
            if et == 0x8100:
                e.add(VLAN1, o)
                e.f["vlan1_tci"] = be(fr, o, 2)
                et = be(fr, o + 2, 2)
                o += 4
                if et in TPIDS:
                    # a tag after the inner tag
                    e.f["ethertype"] = et
                    e.f["parse_stop"] = 1
                    return
        e.f["ethertype"] = et
        if et in MPLS_TYPES:
            ent = be(fr, o, 4)
            e.add(MPLS0, o)
            e.f["mpls0"] = ent
            o += 4
            if not (ent >> 8) & 1:
                ent = be(fr, o, 4)
                e.add(MPLS1, o)
                e.f["mpls1"] = ent
                o += 4
                if not (ent >> 8) & 1:
                    # a third label entry
                    e.f["parse_stop"] = 1
                    return
            nib = fr[o] >> 4
            if nib == 4:
                self.ipv4(o)
            elif nib == 6:
                self.ipv6(o)
            else:
                self.chain_end(o)
            return
        if et == 0x0800:
            self.ipv4(o)
        elif et == 0x86DD:
            self.ipv6(o)
        else:
            self.chain_end(o)

    def ipv4(self, o):
        fr, e = self.fr, self.e
        if fr[o] >> 4 != 4:
            self.mal(MAL_VERSION)
            self.l3_unknown(True)
            return
        if fr[o] & 15 < 5:
            self.mal(MAL_IHL)
            self.l3_unknown(True)
            return
        hl = 4 * (fr[o] & 15)
        if self.cut(o, hl, hl):
            self.l3_unknown(False)
            return
        e.add(IPV4, o)
        e.f["dscp"] = fr[o + 1] >> 2
        e.f["ecn"] = fr[o + 1] & 3
        e.f["ttl"] = fr[o + 8]
        e.f["ip_proto"] = fr[o + 9]
        e.f["ip_src"] = be(fr, o + 12, 4)
        e.f["ip_dst"] = be(fr, o + 16, 4)
        tl = be(fr, o + 2, 2)
        if tl < hl or o + tl > self.n:
            self.mal(MAL_LENGTH)
        if not ipv4_sum_ok(fr[o:o + hl]):
            self.mal(MAL_CHECKSUM)
        ff = be(fr, o + 6, 2)
        e.f["fragmented"] = int((ff >> 13) & 1 == 1 or ff & 0x1FFF != 0)
        if ff & 0x1FFF:
            self.chain_end(o + hl)
            return
        self.l4(o + hl, fr[o + 9])

    def ipv6(self, o):
        fr, e, n = self.fr, self.e, self.n
        if fr[o] >> 4 != 6:
            self.mal(MAL_VERSION)
            self.l3_unknown(True)
            return
        if self.cut(o, 40, 40):
            self.l3_unknown(False)
            return
        e.add(IPV6, o)
        tc = ((fr[o] & 15) << 4) | (fr[o + 1] >> 4)
        e.f["dscp"] = tc >> 2
        e.f["ecn"] = tc & 3
        e.f["ttl"] = fr[o + 7]
        e.f["ip_src"] = be(fr, o + 8, 16)
        e.f["ip_dst"] = be(fr, o + 24, 16)
        if o + 40 + be(fr, o + 4, 2) > n:
            self.mal(MAL_LENGTH)
        nh = fr[o + 6]
        e.f["ip_proto"] = nh
        x = o + 40
        cnt = 0
        while nh in EXT_TYPES:
            if cnt == 2:
                # a third extension header
                e.f["parse_stop"] = 1
                return
            # size as the frame gives it, and as far as the window shows it
            if nh == 44:
                sz_f = 8
            elif x + 1 < n:
                sz_f = (fr[x + 1] + 2) * 4 if nh == 51 else (fr[x + 1] + 1) * 8
            else:
                sz_f = 8
            sz_w = sz_f if (nh == 44 or x + 1 < WINDOW) else 8
            if self.cut(x, sz_f, sz_w):
                return
            e.add(EXT0 + cnt, x)
            this = nh
            nh = fr[x]
            e.f["ip_proto"] = nh
            if this == 44:
                e.f["fragmented"] = 1
                if be(fr, x + 2, 2) >> 3:
                    self.chain_end(x + 8)
                    return
            x += sz_f
            cnt += 1
        self.l4(x, nh)

    def l4(self, y, proto):
        fr, e, n = self.fr, self.e, self.n
        if proto not in (6, 17):
            self.chain_end(y)
            return
        if proto == 17:
            sz_f = sz_w = 8
        else:
            sz_f = 4 * (fr[y + 12] >> 4) if (y + 12 < n and fr[y + 12] >> 4 > 5) else 20
            sz_w = sz_f if y + 12 < WINDOW else 20
        if self.cut(y, sz_f, sz_w):
            return
        e.add(TCPH if proto == 6 else UDPH, y)
        e.f["l4_sport"] = be(fr, y, 2)
        e.f["l4_dport"] = be(fr, y + 2, 2)
        if proto == 6:
            e.f["tcp_flags"] = fr[y + 13]
        self.chain_end(y + sz_f)


HDR_FIELDS = [((VLAN0,), ("off_vlan0", "vlan0_tci")), ((VLAN1,), ("off_vlan1", "vlan1_tci")),
              ((MPLS0,), ("off_mpls0", "mpls0")), ((MPLS1,), ("off_mpls1", "mpls1")),
              ((IPV4, IPV6), ("off_l3",)), ((EXT0,), ("off_ext0",)), ((EXT1,), ("off_ext1",)),
              ((TCPH, UDPH), ("off_l4",)), ((PAYLOAD,), ("off_payload",))]


def finalize(e):
    """Fields of a header are compared only where that header is expected and compared."""
    def sure(bits):
        here = any((e.present >> b) & 1 for b in bits)
        cared = all((e.present_care >> b) & 1 for b in bits)
        return here and cared
    for bits, names in HDR_FIELDS:
        if not sure(bits):
            e.dont_care(*names)
    if not sure((IPV4, IPV6)):
        e.dont_care("ip_src", "ip_dst", "ip_proto", "ttl", "dscp", "ecn")
    if not sure((TCPH,)):
        e.dont_care("tcp_flags")
    if not sure((TCPH, UDPH)):
        e.dont_care("l4_sport", "l4_dport")
    return e


# ---------------------------------------------------------------------------------------------
# scapy's view of the same frame
# ---------------------------------------------------------------------------------------------
def mac_int(s):
    return int(s.replace(":", ""), 16)


def scapy_view(fr, e):
    """Walk scapy's dissection and take every compared field from it; stop on a difference
    with the rules."""
    pkt = Ether(fr)
    at = {}
    ends = {}
    layer = pkt
    off = 0
    while layer is not None and not isinstance(layer, NoPayload):
        hlen = len(layer) - len(layer.payload)
        at.setdefault(off, []).append(layer)
        ends[id(layer)] = off + hlen
        off += hlen
        layer = layer.payload
    got = {}

    def find(off, classes):
        for cand in at.get(off, []):
            if isinstance(cand, classes):
                return cand
        raise RuntimeError("scapy has no %s at offset %d" % (classes, off))

    eth = find(0, (Ether, Dot3))
    got["mac_da"] = mac_int(eth.dst)
    got["mac_sa"] = mac_int(eth.src)
    got["ethertype"] = eth.len if isinstance(eth, Dot3) else eth.type
    last = eth
    for bit, off in e.hdrs:
        if bit == PAYLOAD:
            got["off_payload"] = ends[id(last)]
            continue
        if bit == ETH:
            continue
        if bit in (VLAN0, VLAN1):
            last = find(off, (Dot1Q,))
            got["vlan%d_tci" % (bit - VLAN0)] = (last.prio << 13) | (last.id << 12) | last.vlan
            got["ethertype"] = last.type
        elif bit in (MPLS0, MPLS1):
            last = find(off, (MPLS,))
            got["mpls%d" % (bit - MPLS0)] = ((last.label << 12) | (last.cos << 9)
                                             | (last.s << 8) | last.ttl)
        elif bit == IPV4:
            last = find(off, (IP,))
            got["ip_src"] = int(ipaddress.IPv4Address(last.src))
            got["ip_dst"] = int(ipaddress.IPv4Address(last.dst))
            got["ip_proto"] = last.proto
            got["ttl"] = last.ttl
            got["dscp"] = last.tos >> 2
            got["ecn"] = last.tos & 3
        elif bit == IPV6:
            last = find(off, (IPv6,))
            got["ip_src"] = int(ipaddress.IPv6Address(last.src))
            got["ip_dst"] = int(ipaddress.IPv6Address(last.dst))
            got["ip_proto"] = last.nh
            got["ttl"] = last.hlim
            got["dscp"] = last.tc >> 2
            got["ecn"] = last.tc & 3
        elif bit in (EXT0, EXT1):
            last = find(off, (IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, IPv6ExtHdrFragment,
                              IPv6ExtHdrDestOpt, AH))
            got["ip_proto"] = last.nh
        elif bit == TCPH:
            last = find(off, (TCP,))
            got["l4_sport"] = last.sport
            got["l4_dport"] = last.dport
            got["tcp_flags"] = int(last.flags) & 0xFF
        elif bit == UDPH:
            last = find(off, (UDP,))
            got["l4_sport"] = last.sport
            got["l4_dport"] = last.dport
        got[OFF_OF_HDR[bit]] = off
    for name, val in got.items():
        if name in e.field_care:
            if e.f[name] != val:
                raise RuntimeError("scapy and the rules disagree on %s: %x vs %x"
                                   % (name, val, e.f[name]))
            e.f[name] = val
    return e


# ---------------------------------------------------------------------------------------------
# frame builders
# ---------------------------------------------------------------------------------------------
class Gen:
    def __init__(self, seed):
        self.rnd = random.Random(seed)
        self.frames = []

    def mac(self):
        v = self.rnd.getrandbits(48) & ~(1 << 40)
        return ":".join("%02x" % ((v >> (8 * (5 - i))) & 0xFF) for i in range(6))

    def ip4(self):
        return str(ipaddress.IPv4Address(self.rnd.getrandbits(32)))

    def ip6(self):
        return str(ipaddress.IPv6Address(self.rnd.getrandbits(128)))

    def size(self, hdr_len, kind="mixed"):
        lo = max(MIN_FRAME, hdr_len)
        r = self.rnd.random()
        if kind == "min" or r < 0.30:
            return lo if self.rnd.random() < 0.5 else max(lo, 64)
        if r < 0.85:
            return self.rnd.randint(lo, max(lo, 300))
        if r < 0.985:
            return self.rnd.randint(max(lo, 300), 1518)
        return self.rnd.choice([1518, 2048, 4000, 9000, 9216])

    def l2(self, vlans, outer_tpid):
        eth = Ether(dst=self.mac(), src=self.mac())
        p = eth
        if vlans >= 1:
            cls = Dot1AD if outer_tpid == 0x88A8 else Dot1Q
            p = p / cls(prio=self.rnd.randint(0, 7), id=self.rnd.randint(0, 1),
                        vlan=self.rnd.randint(0, 4095))
        if vlans >= 2:
            p = p / Dot1Q(prio=self.rnd.randint(0, 7), id=self.rnd.randint(0, 1),
                          vlan=self.rnd.randint(0, 4095))
        return p

    def mpls(self, p, labels, mcast=False):
        for i in range(labels):
            p = p / MPLS(label=self.rnd.randint(16, (1 << 20) - 1), cos=self.rnd.randint(0, 7),
                         s=int(i == labels - 1), ttl=self.rnd.randint(0, 255))
        return p

    def ipv4(self, ihl=5, proto=None, **kw):
        opts = []
        if ihl > 5:
            opts = [IPOption(b"\x01" * (4 * (ihl - 5)))]
        args = dict(src=self.ip4(), dst=self.ip4(), ttl=self.rnd.randint(0, 255),
                    tos=self.rnd.randint(0, 255), id=self.rnd.randint(0, 65535),
                    options=opts)
        if proto is not None:
            args["proto"] = proto
        args.update(kw)
        return IP(**args)

    def ipv6(self, **kw):
        args = dict(src=self.ip6(), dst=self.ip6(), hlim=self.rnd.randint(0, 255),
                    tc=self.rnd.randint(0, 255), fl=self.rnd.getrandbits(20))
        args.update(kw)
        return IPv6(**args)

    def ext(self, kind, frag_off=0, frag_m=0, units=None):
        """One IPv6 extension header; units = length in 8-byte units minus one."""
        if units is None:
            units = self.rnd.randint(0, 3)
        if kind == "hbh" or kind == "dst":
            cls = IPv6ExtHdrHopByHop if kind == "hbh" else IPv6ExtHdrDestOpt
            pad = 8 * (units + 1) - 2
            return cls(options=[PadN(optdata=b"\x00" * (pad - 2))], autopad=0)
        if kind == "rt":
            n = max(1, (units + 1) // 2)
            return IPv6ExtHdrRouting(addresses=[self.ip6() for _ in range(n)],
                                     segleft=self.rnd.randint(0, n))
        if kind == "frag":
            return IPv6ExtHdrFragment(offset=frag_off, m=frag_m, id=self.rnd.getrandbits(32))
        if kind == "ah":
            plen = 2 * self.rnd.randint(1, 4)
            return AH(payloadlen=plen, spi=self.rnd.getrandbits(32),
                      seq=self.rnd.getrandbits(32), icv=b"\xaa" * ((plen + 2) * 4 - 12))
        raise ValueError(kind)

    def l4(self, kind):
        if kind == "tcp":
            nopt = self.rnd.choice([0, 0, 0, 1, 2, 10])
            return TCP(sport=self.rnd.randint(0, 65535), dport=self.rnd.randint(0, 65535),
                       flags=self.rnd.randint(0, 255), seq=self.rnd.getrandbits(32),
                       options=[("NOP", None)] * (4 * nopt))
        if kind == "udp":
            return UDP(sport=self.rnd.randint(0, 65535), dport=self.rnd.randint(0, 65535))
        if kind == "icmp":
            return ICMP(type=8, id=self.rnd.randint(0, 65535))
        return None

    def chain_ext(self, ip6, exts, last_nh):
        """IPv6 header followed by the extension headers; AH needs its next header set."""
        p = ip6
        objs = [self.ext(k) if isinstance(k, str) else k for k in exts]
        codes = []
        for o in objs:
            codes.append({IPv6ExtHdrHopByHop: 0, IPv6ExtHdrRouting: 43,
                          IPv6ExtHdrFragment: 44, IPv6ExtHdrDestOpt: 60, AH: 51}[type(o)])
        for i, o in enumerate(objs):
            nxt = codes[i + 1] if i + 1 < len(objs) else last_nh
            o.nh = nxt
            p = p / o
        if not objs:
            p.nh = last_nh
        return p

    def build(self, pkt, size=None, kind="mixed"):
        """Frame bytes: the packet with random payload, padded to at least 60 bytes."""
        hdr = bytes(pkt)
        if size is None:
            size = self.size(len(hdr), kind)
        pay = size - len(hdr)
        if pay > 0:
            pkt = pkt / Raw(bytes(self.rnd.getrandbits(8) for _ in range(pay)))
        fr = bytes(pkt)
        if len(fr) < MIN_FRAME:
            fr = fr + bytes(MIN_FRAME - len(fr))
        return fr

    def add(self, name, fr):
        e = rules(fr)
        scapy_view(fr, e)
        self.frames.append((name, fr, e))


L4_CODE = {"tcp": 6, "udp": 17, "icmp": 1, "none": 59}


def stack(g, vlans=0, tpid=0x8100, labels=0, l3="v4", ihl=5, exts=(), l4="tcp",
          size=None, kind="mixed", **ipkw):
    p = g.l2(vlans, tpid)
    if labels:
        p = g.mpls(p, labels)
    l4p = g.l4(l4)
    if l3 == "v4":
        proto = L4_CODE[l4] if l4 != "none" else 253
        p = p / g.ipv4(ihl=ihl, proto=proto, **ipkw)
    else:
        nh = L4_CODE[l4]
        p = p / g.chain_ext(g.ipv6(**ipkw), list(exts), nh)
    if l4p is not None:
        p = p / l4p
    return g.build(p, size, kind)


def cases(g):
    ext_kinds = ["hbh", "rt", "frag", "dst", "ah"]
    l2_variants = [(0, 0x8100), (1, 0x8100), (1, 0x88A8), (2, 0x8100), (2, 0x88A8)]
    # The paper's three stacks, several sizes each.
    for i in range(12):
        l4 = "tcp" if i % 2 == 0 else "udp"
        sz = [None, 64, 128, 1518][i % 4]
        tp = TPIDS[i % 2]
        g.add("full_v6_%d" % i, stack(g, 2, tp, 2, "v6", exts=["hbh", "dst"], l4=l4, size=sz))
        g.add("full_v6_8b_%d" % i, stack(g, 2, tp, 2, "v6", l4=l4, size=sz,
                                         exts=[g.ext("hbh", units=0), g.ext("dst", units=0)]))
        g.add("full_v4_%d" % i, stack(g, 2, tp, 2, "v4", ihl=5 + i, l4=l4, size=sz))
        g.add("ipv4only_%d" % i, stack(g, 2, tp, 2, "v4", ihl=5, l4=l4, size=sz))
        g.add("simplel2_v4_%d" % i, stack(g, 0, tp, 0, "v4", l4=l4, size=sz))
        g.add("simplel2_v6_%d" % i, stack(g, 0, tp, 0, "v6", exts=["rt", "frag"], l4=l4,
                                          size=sz))
    # Every header combination the parser supports.
    ext_seqs = [[]] + [[a] for a in ext_kinds] + [[a, b] for a in ext_kinds for b in ext_kinds]
    for vl, tp in l2_variants:
        for labels in range(3):
            for l4 in ("tcp", "udp", "icmp"):
                g.add("comb_v%d_%x_m%d_v4_%s" % (vl, tp, labels, l4),
                      stack(g, vl, tp, labels, "v4", ihl=g.rnd.randint(5, 15), l4=l4))
                for seq in ext_seqs:
                    g.add("comb_v%d_%x_m%d_v6_%s_%s" % (vl, tp, labels, "-".join(seq) or "noext",
                                                        l4),
                          stack(g, vl, tp, labels, "v6", exts=seq, l4=l4))
    # IPv4 header length sweep.
    for ihl in range(5, 16):
        for l4 in ("tcp", "udp", "none"):
            g.add("ihl%d_%s" % (ihl, l4), stack(g, g.rnd.randint(0, 2), 0x8100,
                                                g.rnd.randint(0, 2), "v4", ihl=ihl, l4=l4))
    # Frame sizes.
    for sz in (60, 61, 63, 64, 65, 71, 72, 127, 128, 129, 255, 256, 257, 511, 512, 1023, 1024,
               1500, 1514, 1518, 1519, 2047, 2048, 4096, 9000, 9215, 9216):
        g.add("size%d_v4" % sz, stack(g, 1, 0x8100, 0, "v4", l4="udp", size=sz))
        g.add("size%d_v6" % sz, stack(g, 2, 0x88A8, 1, "v6", exts=["hbh"], l4="tcp", size=sz))
    malformed_cases(g)
    fragment_cases(g)
    limit_cases(g)
    nonip_cases(g)


def patch(fr, off, data):
    return fr[:off] + bytes(data) + fr[off + len(data):]


def fix_ipv4_sum(fr, o):
    ihl = fr[o] & 15
    hl = ihl * 4
    h = bytearray(fr[o:o + hl])
    h[10] = h[11] = 0
    s = 0
    for i in range(0, hl, 2):
        s += (h[i] << 8) | h[i + 1]
    while s >> 16:
        s = (s & 0xFFFF) + (s >> 16)
    c = (~s) & 0xFFFF
    return patch(fr, o + 10, [c >> 8, c & 0xFF])


def l3_off(vlans, labels):
    return 14 + 4 * vlans + 4 * labels


def malformed_cases(g):
    for i in range(6):
        vl, lab = i % 3, (i // 3) % 3
        o = l3_off(vl, 0)
        # IPv4 EtherType with another version; IPv6 EtherType with version 4.
        fr = stack(g, vl, 0x8100, 0, "v4", l4="tcp")
        g.add("bad_version_v4_%d" % i, fix_ipv4_sum(patch(fr, o, [0x65 if i % 2 else 0x55]),
                                                   o))
        fr = stack(g, vl, 0x88A8, 0, "v6", l4="udp")
        g.add("bad_version_v6_%d" % i, patch(fr, o, [0x45]))
        # IHL below five, checksum recomputed over the short header.
        for ihl in range(0, 5):
            fr = stack(g, vl, 0x8100, lab, "v4", l4="tcp")
            oo = l3_off(vl, lab)
            g.add("bad_ihl%d_%d" % (ihl, i), patch(fr, oo, [0x40 | ihl]))
        # Total length beyond the frame, and below the header length.
        oo = l3_off(vl, lab)
        fr = stack(g, vl, 0x8100, lab, "v4", ihl=5 + i, l4="udp")
        tl = len(fr) - oo + 1 + g.rnd.randint(0, 100)
        g.add("bad_len_long_%d" % i, fix_ipv4_sum(patch(fr, oo + 2, [tl >> 8, tl & 255]), oo))
        tl = (5 + i) * 4 - 1 - g.rnd.randint(0, 3)
        g.add("bad_len_short_%d" % i, fix_ipv4_sum(patch(fr, oo + 2, [tl >> 8, tl & 255]), oo))
        fr = stack(g, vl, 0x8100, lab, "v6", exts=["dst"], l4="tcp")
        pl = len(fr) - oo - 40 + 1 + g.rnd.randint(0, 100)
        g.add("bad_plen_%d" % i, patch(fr, oo + 4, [pl >> 8, pl & 255]))
        # IPv4 header checksum wrong.
        fr = stack(g, vl, 0x8100, lab, "v4", ihl=5 + 2 * i, l4="tcp")
        bad = fr[oo + 10] ^ (1 << g.rnd.randint(0, 7))
        g.add("bad_csum_%d" % i, patch(fr, oo + 10, [bad]))
    # Truncated headers: 60-byte frames that end inside a header, lengths made consistent.
    for i in range(4):
        # IPv4 with options past the end of a 60-byte frame (IHL 15 at offset 30).
        p = g.l2(2, 0x8100)
        p = g.mpls(p, 2)
        p = p / g.ipv4(ihl=15, proto=253)
        fr = bytes(p)[:60]
        g.add("trunc_ipv4_%d" % i, fr)
        # IPv6 header cut.
        p = g.mpls(g.l2(2, 0x88A8), 2) / g.ipv6(nh=59)
        fr = bytes(p)[:60]
        g.add("trunc_ipv6_%d" % i, fr)
        # Extension header cut: IPv6 at 14, a 32-byte hop-by-hop header from 54.
        p = g.chain_ext(g.ipv6(), [g.ext("hbh", units=3)], 6) / g.l4("tcp")
        fr = g.l2(0, 0x8100) / p
        b = bytes(fr)[:60 + 4 * i]
        b = patch(b, 18, [(len(b) - 54) >> 8, (len(b) - 54) & 255])
        g.add("trunc_ext0_%d" % i, b)
        # Second extension header cut.
        p = g.chain_ext(g.ipv6(), [g.ext("rt", units=0), g.ext("dst", units=3)], 17)
        fr = bytes(g.l2(1, 0x8100) / p / g.l4("udp"))
        cut = len(fr) - 8 - 32 + 10 + 2 * i
        b = fr[:cut]
        b = patch(b, 18 + 4, [(cut - 58) >> 8, (cut - 58) & 255])
        g.add("trunc_ext1_%d" % i, b)
        # TCP header cut (IPv4 total length made equal to the cut frame).
        p = g.mpls(g.l2(2, 0x8100), 2) / g.ipv4(ihl=5, proto=6) / g.l4("tcp")
        b = bytes(p)[:60]
        tl = 60 - 30
        b = fix_ipv4_sum(patch(b, 32, [tl >> 8, tl & 255]), 30)
        g.add("trunc_tcp_%d" % i, b)
        # TCP options cut: data offset 15 on a 60-byte frame.
        p = g.l2(0, 0x8100) / g.ipv4(ihl=5, proto=6) / TCP(sport=1, dport=2,
                                                           options=[("NOP", None)] * 40)
        b = bytes(p)[:60 + i]
        b = fix_ipv4_sum(patch(b, 16, [0, len(b) - 14]), 14)
        g.add("trunc_tcpopt_%d" % i, b)
        # UDP header cut behind a full IPv6 stack.
        p = g.mpls(g.l2(2, 0x8100), 2) / g.chain_ext(g.ipv6(), ["hbh"], 17) / g.l4("udp")
        b = bytes(p)
        cut = len(b) - 8 + 3 + i
        b = b[:cut]
        off = 30
        pl = cut - off - 40
        b = patch(b, off + 4, [pl >> 8, pl & 255])
        g.add("trunc_udp_%d" % i, b)


def fragment_cases(g):
    for i in range(4):
        vl, lab = i % 3, i % 2
        g.add("frag4_mf_first_%d" % i, stack(g, vl, 0x8100, lab, "v4", l4="tcp", flags="MF"))
        g.add("frag4_mf_mid_%d" % i, stack(g, vl, 0x8100, lab, "v4", l4="udp", flags="MF",
                                           frag=g.rnd.randint(1, 8191)))
        g.add("frag4_last_%d" % i, stack(g, vl, 0x8100, lab, "v4", l4="tcp",
                                         frag=g.rnd.randint(1, 8191)))
        g.add("frag4_df_%d" % i, stack(g, vl, 0x8100, lab, "v4", l4="tcp", flags="DF"))
        f0 = g.ext("frag", frag_off=0, frag_m=1)
        g.add("frag6_first_%d" % i, stack(g, vl, 0x8100, lab, "v6", exts=[f0], l4="tcp"))
        f1 = g.ext("frag", frag_off=g.rnd.randint(1, 8191), frag_m=i % 2)
        g.add("frag6_later_%d" % i, stack(g, vl, 0x8100, lab, "v6", exts=[f1], l4="udp"))
        f2 = g.ext("frag", frag_off=g.rnd.randint(1, 8191), frag_m=1)
        g.add("frag6_ext1_later_%d" % i, stack(g, vl, 0x88A8, lab, "v6", exts=["hbh", f2],
                                               l4="tcp"))
        f3 = g.ext("frag", frag_off=g.rnd.randint(1, 8191), frag_m=1)
        g.add("frag6_ext0_later_dst_%d" % i, stack(g, vl, 0x8100, lab, "v6",
                                                   exts=[f3, "dst"], l4="tcp"))
        f4 = g.ext("frag", frag_off=0, frag_m=0)
        g.add("frag6_atomic_%d" % i, stack(g, vl, 0x8100, lab, "v6", exts=["dst", f4],
                                           l4="udp"))


def limit_cases(g):
    ext_kinds = ["hbh", "rt", "dst", "ah", "frag"]
    for i in range(10):
        seq = [g.rnd.choice(ext_kinds[:4]) for _ in range(3 + (i % 2))]
        g.add("ext3_%d" % i, stack(g, i % 3, 0x8100, i % 3, "v6", exts=seq,
                                   l4=["tcp", "udp"][i % 2]))
    # Headers past the 256-byte window.
    for i in range(6):
        # a long first extension header puts the L4 header past byte 256
        units = 25 + i
        fr = stack(g, 0, 0x8100, 0, "v6", exts=[g.ext("hbh", units=units)],
                   l4=["tcp", "udp"][i % 2], size=600 + 50 * i)
        g.add("window_l4_%d" % i, fr)
        # the second extension header starts past byte 256
        fr = stack(g, 2, 0x8100, 2, "v6", exts=[g.ext("dst", units=30), "rt"], l4="tcp",
                   size=700)
        g.add("window_ext1_%d" % i, fr)
        # both extension headers inside, the L4 header past byte 256
        fr = stack(g, 1, 0x88A8, 1, "v6",
                   exts=[g.ext("rt", units=10), g.ext("hbh", units=14 + i)], l4="udp",
                   size=900)
        g.add("window_l4b_%d" % i, fr)
        # the L4 header is the last one inside the window
        fr = stack(g, 0, 0x8100, 0, "v6", exts=[g.ext("hbh", units=20)], l4="udp",
                   size=400)
        g.add("window_l4_inside_%d" % i, fr)
        # no L4 protocol, payload past byte 256
        fr = stack(g, 0, 0x8100, 0, "v6", exts=[g.ext("dst", units=26 + i)], l4="icmp",
                   size=500)
        g.add("window_payload_%d" % i, fr)
    # Headers that start inside the window and end past it (an AH of (n + 2) * 4 bytes places
    # the next header on any offset of 4): TCP options, the TCP fixed part, UDP.
    for i in range(4):
        def ah(plen):
            return AH(payloadlen=plen, spi=g.rnd.getrandbits(32), seq=g.rnd.getrandbits(32),
                      icv=b"\xaa" * ((plen + 2) * 4 - 12))
        # TCP at 54 + (n + 2) * 4 with data offset 15: options past byte 256
        fr = stack(g, 0, 0x8100, 0, "v6", exts=[ah(38 + 2 * i)], l4="tcp", size=600)
        fr = patch(fr, 54 + (40 + 2 * i) * 4 + 12, [0xF0])
        g.add("window_tcpopt_%d" % i, fr)
        # TCP fixed part across byte 256 (TCP at 242 or 246)
        fr = stack(g, 0, 0x8100, 0, "v6", exts=[ah(45 + i % 2)], l4="tcp", size=500)
        g.add("window_tcp_%d" % i, fr)
        # UDP at 250: its last bytes past byte 256
        fr = stack(g, 2, TPIDS[i % 2], 0, "v6", exts=[ah(45)], l4="udp", size=400)
        g.add("window_udp_%d" % i, fr)
        # TCP ending at byte 254 (data offset 5 at 234): complete, payload offset 254
        fr = stack(g, 0, 0x8100, 0, "v6", exts=[ah(43)], l4="tcp", size=300 + i)
        g.add("window_tcp_inside_%d" % i, fr)
    # Third VLAN tag, inner 0x88A8, third MPLS label.
    for i in range(4):
        p = g.l2(2, TPIDS[i % 2]) / Dot1Q(vlan=g.rnd.randint(0, 4095)) / g.ipv4() / g.l4("tcp")
        g.add("vlan3_%d" % i, g.build(p))
        p = g.l2(1, 0x8100) / Dot1AD(vlan=g.rnd.randint(0, 4095)) / g.ipv4() / g.l4("tcp")
        g.add("vlan_inner_88a8_%d" % i, g.build(p))
        p = g.l2(i % 3, 0x8100)
        for k in range(3):
            p = p / MPLS(label=g.rnd.randint(16, 1000), s=int(k == 2), ttl=64)
        g.add("mpls3_%d" % i, g.build(p / g.ipv4() / g.l4("udp")))


def nonip_cases(g):
    for i in range(4):
        vl = i % 3
        p = g.l2(vl, 0x8100) / ARP(psrc=g.ip4(), pdst=g.ip4(), hwsrc=g.mac())
        g.add("arp_%d" % i, g.build(p))
        p = g.l2(vl, 0x88A8)
        p.lastlayer().type = 0x88CC
        g.add("lldp_%d" % i, g.build(p / Raw(b"\x02\x07\x04" + bytes(20))))
        p = Dot3(dst=g.mac(), src=g.mac()) / LLC(dsap=0x42, ssap=0x42, ctrl=3)
        fr = bytes(g.build(p, size=60 + 40 * i))
        g.add("llc_%d" % i, fr)
        p = g.l2(vl, 0x8100)
        p.lastlayer().type = 0x88F7
        g.add("ptp_%d" % i, g.build(p / Raw(bytes(44))))
        # MPLS whose bottom entry is followed by a pseudowire control word (nibble 0)
        p = g.mpls(g.l2(vl, 0x8100), 1 + i % 2) / Raw(b"\x00\x00\x00\x00") / Ether(
            dst=g.mac(), src=g.mac()) / g.ipv4() / g.l4("tcp")
        g.add("mpls_pw_%d" % i, g.build(p))
        # MPLS multicast EtherType
        fr = stack(g, vl, 0x8100, 1 + i % 2, ["v4", "v6"][i % 2], l4="tcp")
        o = 12 + 4 * vl
        g.add("mpls_mc_%d" % i, patch(fr, o, [0x88, 0x48]))


def render(frames):
    out = []
    out.append("# prs_corpus.txt: GENERATED FILE, do not edit.")
    out.append("# Generated by: %s (seed %d)." % (GEN_CMD, SEED))
    out.append("# Directed header-parser corpus built with scapy; the record format is given")
    out.append("# in the generator's header. Field order of the care mask:")
    for i in range(0, len(FIELD_NAMES), 8):
        out.append("#   " + " ".join("%d:%s" % (j, FIELD_NAMES[j])
                                     for j in range(i, min(i + 8, len(FIELD_NAMES)))))
    for idx, (name, fr, e) in enumerate(frames):
        f = e.f
        out.append("F %d %d %s" % (idx, len(fr), name))
        for i in range(0, len(fr), 64):
            out.append("D " + fr[i:i + 64].hex())
        out.append("P %03x %02x %02x %02x %02x %02x %02x %02x %02x %02x %x" % (
            e.present, f["off_vlan0"], f["off_vlan1"], f["off_mpls0"], f["off_mpls1"],
            f["off_l3"], f["off_ext0"], f["off_ext1"], f["off_l4"], f["off_payload"],
            f["parse_stop"]))
        out.append("L %012x %012x %04x %04x %04x %08x %08x" % (
            f["mac_da"], f["mac_sa"], f["ethertype"], f["vlan0_tci"], f["vlan1_tci"],
            f["mpls0"], f["mpls1"]))
        out.append("I %032x %032x %02x %02x %02x %x %04x %04x %02x %x %x %x" % (
            f["ip_src"], f["ip_dst"], f["ip_proto"], f["ttl"], f["dscp"], f["ecn"],
            f["l4_sport"], f["l4_dport"], f["tcp_flags"], f["malformed"], f["mal_cause"],
            f["fragmented"]))
        out.append("C %03x %08x" % (e.present_care, e.care_mask()))
        out.append("E")
    out.append("Z %d" % len(frames))
    return "\n".join(out) + "\n"


def check_coverage(frames):
    """The corpus must hold every case class the test plan lists."""
    causes = {e.f["mal_cause"] for _, _, e in frames if e.f["malformed"]}
    need = {MAL_VERSION, MAL_IHL, MAL_LENGTH, MAL_TRUNCATED, MAL_CHECKSUM}
    if not need <= causes:
        raise RuntimeError("malformed causes missing: %s" % (need - causes))
    if not any(e.f["parse_stop"] for _, _, e in frames):
        raise RuntimeError("no parse_stop case")
    if not any(e.f["fragmented"] for _, _, e in frames):
        raise RuntimeError("no fragmented case")
    if not any(len(fr) > 1518 for _, fr, _ in frames):
        raise RuntimeError("no jumbo frame")


def generate():
    g = Gen(SEED)
    cases(g)
    check_coverage(g.frames)
    return render(g.frames)

# ---------------------------------------------------------------------------------------------
# editor corpus
# ---------------------------------------------------------------------------------------------
PED_SEED = 20261219
ROUTER_MAC = 0x02AB_CD00_0001
VOP_NONE, VOP_PUSH, VOP_POP, VOP_REWRITE = 0, 1, 2, 3
MOP_NONE, MOP_PUSH, MOP_POP, MOP_SWAP = 0, 1, 2, 3
HDR = {"ETH": 0, "VLAN0": 1, "VLAN1": 2, "MPLS0": 3, "MPLS1": 4, "IPV4": 5, "IPV6": 6,
       "UDP": 10}


def dec(x):
    return x - 1 if x > 0 else 0


def mac_str(v):
    return ":".join("%02x" % ((v >> (8 * (5 - i))) & 0xFF) for i in range(6))


def build_frame(h):
    """scapy frame of a header list h: da, sa, tags [(tpid, pcp, dei, vid)], labels
    [(label, tc, s, ttl)], l3 ("v4", "v6", None), ip fields, payload bytes, ethertype."""
    p = Ether(dst=mac_str(h["da"]), src=mac_str(h["sa"]))
    for tpid, pcp, dei, vid in h["tags"]:
        p = p / (Dot1AD if tpid == 0x88A8 else Dot1Q)(prio=pcp, id=dei, vlan=vid)
    if h["labels"]:
        for label, tc, sb, ttl in h["labels"]:
            p = p / MPLS(label=label, cos=tc, s=sb, ttl=ttl)
    if h["l3"] == "v4":
        p = p / IP(src=h["src"], dst=h["dst"], ttl=h["ttl"], chksum=h.get("chksum")) / \
            UDP(sport=h["sport"], dport=h["dport"], chksum=0)
    elif h["l3"] == "v6":
        p = p / IPv6(src=h["src"], dst=h["dst"], hlim=h["ttl"]) / \
            UDP(sport=h["sport"], dport=h["dport"], chksum=0)
    raw = bytes(p / Raw(h["payload"])) if h["payload"] else bytes(p)
    if not h["labels"] and h["l3"] is None:
        # another EtherType after the tags
        n = 12 + 4 * len(h["tags"])
        raw = raw[:n] + h["ethertype"].to_bytes(2, "big") + raw[n + 2:]
    return raw


def ped_edit(h, rw, nh):
    """The chapter's edit rules on a header list; returns the output header list."""
    o = dict(h)
    o["tags"] = list(h["tags"])
    o["labels"] = list(h["labels"])
    asks = rw["routed"] or rw["vlan_op"] != VOP_NONE or rw["vlan1_op"] != VOP_NONE
    if not asks:
        return o
    routed = rw["routed"]
    has_t0 = len(h["tags"]) >= 1
    has_t1 = len(h["tags"]) >= 2
    ip = h["l3"] is not None
    has_m = len(h["labels"]) >= 1
    bottom = len(h["labels"]) == 1
    if routed:
        o["da"] = nh["dmac"]
        o["sa"] = ROUTER_MAC if nh["smac_router"] else nh["smac"]
    if routed and nh["evid_en"]:
        if has_t0:
            op0 = VOP_POP if nh["evid_untag"] else VOP_REWRITE
        else:
            op0 = VOP_NONE if nh["evid_untag"] else VOP_PUSH
        vid0 = nh["evid"]
    else:
        op0, vid0 = rw["vlan_op"], rw["vlan_vid"]
    op1, vid1 = rw["vlan1_op"], rw["vlan1_vid"]
    t0 = h["tags"][0] if has_t0 else None
    t1 = h["tags"][1] if has_t1 else None
    if t0 and op0 == VOP_REWRITE:
        t0 = (t0[0], t0[1], t0[2], vid0)
    if t1 and op1 == VOP_REWRITE:
        t1 = (t1[0], t1[1], t1[2], vid1)
    if op0 == VOP_POP:
        t0 = None
    if op1 == VOP_POP:
        t1 = None
    n1 = (0x8100, rw["vlan_pcp"], 0, vid1) if op1 == VOP_PUSH else None
    if op0 == VOP_PUSH:
        rest = [t for t in (n1, t0, t1) if t]
        n0 = (0x88A8 if len(rest) + 1 >= 2 else 0x8100, rw["vlan_pcp"], 0, vid0)
        o["tags"] = [n0] + rest
    else:
        o["tags"] = [t for t in (t0, n1, t1) if t]
    ip_edit = False
    mop = nh["mpls_op"] if routed else MOP_NONE
    if mop == MOP_PUSH:
        top = h["labels"][0] if has_m else None
        tc = nh["tc"] if nh["tc_set"] else (top[1] if top else 0)
        ip_edit = routed and ip and not has_m
        if nh["ttl_set"]:
            ttl = nh["ttl"]
        elif top:
            ttl = dec(top[3])
        elif ip:
            ttl = dec(h["ttl"])
        else:
            ttl = 255
        labels = [nh["label0"], nh["label1"]] if nh["push2"] else [nh["label0"]]
        pushed = [(lab, tc, int(i == len(labels) - 1 and not has_m), ttl)
                  for i, lab in enumerate(labels)]
        o["labels"] = pushed + o["labels"]
    elif mop == MOP_SWAP and has_m:
        top = h["labels"][0]
        o["labels"][0] = (nh["label0"], nh["tc"] if nh["tc_set"] else top[1], top[2],
                          dec(top[3]))
    elif mop == MOP_POP and has_m and (not bottom or ip):
        o["labels"] = o["labels"][1:]
        ip_edit = routed and ip and bottom
    else:
        ip_edit = routed and ip and not has_m
    if ip_edit and not (h["l3"] == "v4" and h["ttl"] == 0):
        o["ttl"] = dec(h["ttl"])
        o["chksum"] = None  # scapy computes the header checksum of the edited header
    return o


def nh_words(nh):
    h0 = nh["dmac"] | (nh["smac"] << 48) | (nh["smac_router"] << 96)
    h1 = (nh["label0"] | (nh["label1"] << 20) | (nh["mpls_op"] << 40) | (nh["push2"] << 42) |
          (nh["tc"] << 43) | (nh["tc_set"] << 46) | (nh["ttl"] << 47) | (nh["ttl_set"] << 55) |
          (nh["evid"] << 56) | (nh["evid_en"] << 68) | (nh["evid_untag"] << 69))
    return h0, h1


def ped_cases():
    rnd = random.Random(PED_SEED)
    recs = []
    shapes = [(nt, nl, l3) for nt in range(3) for nl in range(3) for l3 in ("v4", "v6", None)]
    big = [1518, 2048]

    def rnd_nh(mop):
        return {"dmac": rnd.getrandbits(48), "smac": rnd.getrandbits(48),
                "smac_router": rnd.randint(0, 1), "label0": rnd.getrandbits(20),
                "label1": rnd.getrandbits(20), "mpls_op": mop, "push2": rnd.randint(0, 1),
                "tc": rnd.randint(0, 7), "tc_set": rnd.randint(0, 1), "ttl": rnd.randint(0, 255),
                "ttl_set": rnd.randint(0, 1), "evid": rnd.randint(0, 4095),
                "evid_en": int(rnd.random() < 0.3), "evid_untag": rnd.randint(0, 1)}

    k = 0
    for si, (nt, nl, l3) in enumerate(shapes):
        for variant in range(8):
            tags = []
            for i in range(nt):
                tpid = (0x88A8 if rnd.randint(0, 1) else 0x8100) if i == 0 else 0x8100
                tags.append((tpid, rnd.randint(0, 7), rnd.randint(0, 1), rnd.randint(0, 4095)))
            labels = [(rnd.randint(16, (1 << 20) - 1), rnd.randint(0, 7), int(i == nl - 1),
                       rnd.randint(0, 255)) for i in range(nl)]
            h = {"da": rnd.getrandbits(48) & ~(1 << 40), "sa": rnd.getrandbits(48) & ~(1 << 40),
                 "tags": tags, "labels": labels, "l3": l3, "ttl": rnd.randint(1, 255),
                 "sport": rnd.getrandbits(16), "dport": rnd.getrandbits(16),
                 "ethertype": 0x88B5}
            if l3 == "v4":
                h["src"] = str(ipaddress.IPv4Address(rnd.getrandbits(32)))
                h["dst"] = str(ipaddress.IPv4Address(rnd.getrandbits(32)))
            elif l3 == "v6":
                h["src"] = str(ipaddress.IPv6Address(rnd.getrandbits(128)))
                h["dst"] = str(ipaddress.IPv6Address(rnd.getrandbits(128)))
            hdr = len(build_frame(dict(h, payload=b"")))
            size = rnd.choice([60, 64, 65, 80, 127, 128, 129, 200, 333]) if variant != 7 \
                else big[si % 2]
            size = max(size, hdr + 1)
            pay = bytes(rnd.getrandbits(8) for _ in range(size - hdr))
            if nl and l3 is None:
                pay = bytes([0x10 | (pay[0] & 0x0F)]) + pay[1:]  # not an IP version nibble
            h["payload"] = pay
            if variant < 4:
                # bridged: every pair of tag operations over the shapes
                rw = {"routed": 0, "vlan_op": (k // 4) % 4, "vlan1_op": k % 4}
                nh = rnd_nh(MOP_NONE)
                k += 1
            else:
                rw = {"routed": 1, "vlan_op": rnd.randint(0, 3), "vlan1_op": rnd.randint(0, 3)}
                nh = rnd_nh(variant - 4)
            rw.update({"nhop": 0, "vlan_vid": rnd.randint(0, 4095),
                       "vlan_pcp": rnd.randint(0, 7), "vlan1_vid": rnd.randint(0, 4095)})
            name = "ped_t%d_l%d_%s_%s_%d" % (nt, nl, l3 or "raw",
                                             "routed" if rw["routed"] else "bridged", variant)
            recs.append((name, h, rw, nh))
    # the length-change extremes
    for name, nt, nl, op, push2, vo in (("ped_min_delta", 2, 2, MOP_POP, 0, VOP_POP),
                                        ("ped_max_delta", 0, 0, MOP_PUSH, 1, VOP_PUSH),
                                        ("ped_min_delta_bottom", 2, 1, MOP_POP, 0, VOP_POP),
                                        ("ped_max_delta_v6", 0, 0, MOP_PUSH, 1, VOP_PUSH)):
        v6 = name.endswith("v6")
        tags = [(0x88A8, 3, 0, 100), (0x8100, 5, 1, 200)][:nt]
        labels = [(1000 + i, 2, int(i == nl - 1), 64) for i in range(nl)]
        h = {"da": 0x001122334455, "sa": 0x00AABBCCDDEE, "tags": tags, "labels": labels,
             "l3": "v6" if v6 else "v4", "ttl": 64, "sport": 1234, "dport": 5678,
             "ethertype": 0x88B5,
             "src": "2001:db8::1" if v6 else "10.0.0.1",
             "dst": "2001:db8::2" if v6 else "10.0.0.2"}
        hdr = len(build_frame(dict(h, payload=b"")))
        h["payload"] = bytes(range(60 - hdr if 60 > hdr else 1))
        rw = {"routed": 1, "nhop": 0, "vlan_op": vo, "vlan1_op": vo, "vlan_vid": 300,
              "vlan_pcp": 6, "vlan1_vid": 400}
        nh = rnd_nh(op)
        nh.update({"push2": push2, "evid_en": 0})
        recs.append((name, h, rw, nh))
    out = ["# ped_corpus.txt: GENERATED FILE, do not edit.",
           "# Generated by: %s (seed %d)." % (GEN_CMD, PED_SEED),
           "# Editor corpus built with scapy; the record format is given in the generator's",
           "# header.",
           "M %012x" % ROUTER_MAC]
    deltas = set()
    for idx, (name, h, rw, nh) in enumerate(recs):
        fin = build_frame(h)
        oh = ped_edit(h, rw, nh)
        fout = build_frame(oh)
        if oh.get("chksum", 0) is None and h["l3"] == "v4":
            # scapy's full computation of the edited header's checksum must equal the
            # incremental update of RFC 1624 equation 3 on the input's checksum.
            ni = 14 + 4 * len(h["tags"]) + 4 * len(h["labels"])
            no = 14 + 4 * len(oh["tags"]) + 4 * len(oh["labels"])
            hc = int.from_bytes(fin[ni + 10:ni + 12], "big")
            t = (~hc & 0xFFFF) + 0xFEFF
            t = (t & 0xFFFF) + (t >> 16)
            if int.from_bytes(fout[no + 10:no + 12], "big") != (~t & 0xFFFF):
                raise RuntimeError("%s: checksum differs from the incremental update" % name)
        nt, nl = len(h["tags"]), len(h["labels"])
        l3o = 14 + 4 * nt + 4 * nl
        present = 1 << HDR["ETH"]
        if nt >= 1:
            present |= 1 << HDR["VLAN0"]
        if nt >= 2:
            present |= 1 << HDR["VLAN1"]
        if nl >= 1:
            present |= 1 << HDR["MPLS0"]
        if nl >= 2:
            present |= 1 << HDR["MPLS1"]
        if h["l3"] == "v4":
            present |= (1 << HDR["IPV4"]) | (1 << HDR["UDP"])
        elif h["l3"] == "v6":
            present |= (1 << HDR["IPV6"]) | (1 << HDR["UDP"])
        if h["l3"] == "v4":
            hdr_len = l3o + 12
        elif h["l3"] == "v6":
            hdr_len = l3o + 8
        else:
            hdr_len = l3o
        hdr_len = max(hdr_len, 14 + 4 * nt + 4 * nl)
        delta = len(fout) - len(fin)
        deltas.add(delta)
        if hdr_len > 60 or hdr_len + delta > len(fout):
            raise RuntimeError("%s: header part %d past the shortest frame" % (name, hdr_len))
        if fin[hdr_len:] != fout[hdr_len + delta:]:
            raise RuntimeError("%s: the bytes behind the header part differ" % name)
        h0, h1 = nh_words(nh)
        out.append("F %d %d %s" % (idx, len(fin), name))
        for i in range(0, len(fin), 64):
            out.append("D " + fin[i:i + 64].hex())
        out.append("P %03x %02x %02x %02x %02x %02x" % (
            present, 14 if nt >= 1 else 0, 18 if nt >= 2 else 0, 14 + 4 * nt if nl else 0,
            18 + 4 * nt if nl >= 2 else 0, l3o if h["l3"] else 0))
        out.append("R %x %03x %x %03x %x %x %03x" % (
            rw["routed"], rw["nhop"], rw["vlan_op"], rw["vlan_vid"], rw["vlan_pcp"],
            rw["vlan1_op"], rw["vlan1_vid"]))
        out.append("N %025x %018x" % (h0, h1))
        out.append("H %d" % hdr_len)
        out.append("X %d" % len(fout))
        for i in range(0, len(fout), 64):
            out.append("Y " + fout[i:i + 64].hex())
        out.append("E")
    if not {-12, 16} <= deltas:
        raise RuntimeError("length-change extremes missing: %s" % sorted(deltas))
    out.append("Z %d" % len(recs))
    return "\n".join(out) + "\n"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--out", required=True, help="output folder (tests/cases)")
    ap.add_argument("--check", action="store_true",
                    help="generate twice, compare both with each other and the file in --out")
    args = ap.parse_args()
    rc = 0
    for fname, gen in (("prs_corpus.txt", generate), ("ped_corpus.txt", ped_cases)):
        path = os.path.join(args.out, fname)
        text = gen()
        if args.check:
            again = gen()
            if text != again:
                print("gen_corpus: two runs of %s differ" % fname)
                return 1
            with open(path) as fh:
                if fh.read() != text:
                    print("gen_corpus: %s differs from a new run" % path)
                    return 1
            print("gen_corpus: two runs identical and equal to %s" % path)
            continue
        os.makedirs(args.out, exist_ok=True)
        fd, tmp = tempfile.mkstemp(dir=args.out)
        with os.fdopen(fd, "w") as fh:
            fh.write(text)
        os.chmod(tmp, 0o644)
        os.replace(tmp, path)
        print("gen_corpus: %d frames written to %s" % (text.count("\nF "), path))
    return rc


if __name__ == "__main__":
    sys.exit(main())
