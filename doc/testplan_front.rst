Test plan: front end (aggregator and parser)
=============================================

This chapter is the test plan of the front end: the scapy corpus of the header parser, the
parser testbench (``dv/tb/prs``, top ``ita_tb_prs``) and the aggregator testbench
(``dv/tb/ing``, top ``ita_tb_ing``). Both testbenches are written from the specification (the
requirements, :doc:`architecture`, :doc:`interfaces`, :doc:`prs` "Header rules", :doc:`ing`,
:doc:`registers` "Table-access window", :doc:`integration` "Resets" and the package comments),
not from the RTL; the one look inside the design is the parser bench's probe of the stages'
collision outputs, which the parser chapter names in its stage interface. Both run in both
shipped configurations: ``make test TB=prs CFG=edge``, ``make test TB=prs CFG=lab``,
``make test TB=ing CFG=edge``, ``make test TB=ing CFG=lab`` (the runs and their plusargs are
registered in ``dv/tb/prs/tb.mk`` and ``dv/tb/ing/tb.mk``).

Environment
-----------

The unit benches use the classes of the one environment of :doc:`verification`:

* ``ita_frame`` and ``ita_mdl_parser`` (the reference model's frame and parser, package
  ``ita_model_pkg``, ``dv/model``). An ``ita_mdl_parser`` object is one expected parse: the
  ``parse_result_t`` values, care masks for the fields the specification leaves open, and the
  headers found (for collision and coverage bookkeeping). ``compare()`` checks a result of the
  design against it: metadata exactly, every cared field.
* ``ita_hdr_stack`` (the constrained-random header stack, package ``ita_env_pkg``,
  ``dv/env``). ``randomize()`` draws a stack under its constraints; ``fill_urandom()`` draws
  the same fields under the same constraints without the solver (Verilator's ``randomize()``
  runs an external solver and took about 0.2 s of wall time per call on the shared machine).
  The parser runs take one stack in 50 from ``randomize()`` and the others from
  ``fill_urandom()``; each run prints how many came from the solver.
* ``ita_dv_pkg`` (``dv/common``): unit-level agents only: the core-bus word, the core-bus
  driver and monitor, and the corpus reader ``ita_prs_corpus``. It imports ``ita_model_pkg``
  and ``ita_env_pkg``.

Every run is self-checking against expected values from the model or from scapy, never from
the design. A run passes only with ``TEST PASSED`` and no error; it fails on its cycle
watchdog (``+max_cycles``). Runs start from a random initial state
(``+verilator+rand+reset+2``) with the RTL's assertions on. Core-bus handshakes, results and
events are sampled at the falling edge of the core clock, when every input of the receiver
has settled; a cycle number is that of the falling edge.

Corpus
------

``dv/corpus/gen_corpus.py`` (Python 3, scapy 2.8.0 from ``dv/corpus/requirements.txt``)
writes ``tests/cases/prs_corpus.txt``, a generated file that says so in its first lines,
committed with its generator. ``make corpus`` regenerates it; ``make corpus-check`` generates
it into the build folder and fails unless it equals the committed file (the generator is
seeded, so its output is deterministic); ``--check`` generates it twice in memory and compares
both runs with the committed file. The record format is described at the top of the generator
and of the file.

Where the expected values come from: header presence, offsets, payload offset, MAC addresses,
EtherType, VLAN TCIs, MPLS entries, IP addresses (IPv6 full width), protocol or final next
header, TTL or hop limit, DSCP, ECN, L4 ports and TCP flags from scapy's own dissection of the
frame bytes; malformed flag and cause, checksum, truncation, fragmentation, parse stop and
the cut at the parser's limits from the generator's rules (the header parser chapter, "Header
rules"), applied to the raw bytes. The two views are compared field by field and the generator
stops on a difference.

Rules (the header parser chapter, "Header rules", as the generator and ``ita_mdl_parser``
both apply them): outer tag on TPID 0x8100 or 0x88A8, inner tag on 0x8100, an inner 0x88A8
ends the chain as an unknown EtherType, a tag after the inner tag sets parse stop; MPLS on
0x8847 or 0x8848, a third entry sets parse stop, below the bottom entry the nibble selects
IPv4 or IPv6; IPv4 checks in the order version, IHL, truncated (the chain ends at each),
total length, checksum (the parse goes on); IPv6 version, truncated, payload length (the parse
goes on); extension headers 0, 43, 60, 44 (fragment, 8 bytes) and 51 (AH), a third sets parse
stop; a fragment (IPv4 MF or offset, IPv6 fragment header) is marked, a non-first fragment has
no transport header; TCP data offset below 5 counts as 5; a header is present only when it is
complete within the frame and the 256-byte window, a header that ends past the frame is
truncated, one that ends past the window sets parse stop; HDR_PAYLOAD only without a
malformed mark and without parse stop, below byte 256; the first malformed cause in header
order.

Not compared (care masks), because the specification does not fix them: the presence, offset
and fields of an IP header whose version or IHL is wrong, and the fragmented flag then or when
the IP header is cut; parse stop, malformed flag and cause when one header ends past both the
frame and the window; parse stop when the payload offset reaches byte 256; the fields of a
header that is not present.

Cases (1,821 frames): the paper's full, IPv4-only and simple-L2 stacks in several sizes; every
combination of 0-2 tags (outer 0x8100 or 0x88A8), 0-2 labels, IPv4 (random IHL 5-15) or IPv6
with 0-2 extension headers of the five kinds in every order, with TCP, UDP or ICMP; an IHL
sweep 5-15; sizes 60 to 1,518 bytes and jumbo frames up to 9,216; malformed frames of every
cause (bad version both ways, IHL 0-4, total length long and short, IPv6 payload length,
truncated IPv4 options, IPv6 header, first and second extension header, TCP header and
options, UDP header, bad IPv4 checksum); IPv4 first, middle and last fragments and DF; IPv6
fragment headers at offset zero and later, first and second position; a third and fourth
extension header; headers that end past byte 256 (first and second extension header, TCP
options, the TCP fixed part, UDP) and a TCP header that ends at byte 254; a third tag, an inner
0x88A8, a third label; non-IP EtherTypes (ARP, LLDP, PTP, 802.3 length with LLC, MPLS with a
pseudowire control word, MPLS multicast EtherType). The generator checks that every malformed
cause, parse stop, fragmentation and a jumbo frame are present.

Parser testbench (dv/tb/prs)
----------------------------

``ita_prs`` is driven directly on the core bus (``core_ctl_t``): frames start on any 8-byte
lane, words are shared between frames, bytes outside frames and the control fields of an idle
bus carry random values. The environment (``ita_prs_env``) has the core-bus driver, a monitor
on the word output, the result monitor, a buffer-manager model that returns each descriptor
credit (``i_res_credit``) a programmable delay after its result or withholds credits in
bursts, a lookup-path model that raises ``i_res_hold`` at random, an output ready generator,
the scoreboard and coverage. Metadata of every frame is random (the parser passes it through);
5% of the random frames carry an end-of-frame error mark.

Checks in every run:

* words out equal words in: same order, control exactly, data on the frame bytes;
* one result per frame, in frame order, equal to the expectation on every compared field
  (metadata exactly);
* no result in a cycle with ``i_res_hold`` high; no result without a descriptor credit (the
  model counts the parser's credits from ``DESC_CREDITS``; a credit returned in a cycle counts
  from the next);
* the malformed interrupt in exactly the cycles of a result with the malformed bit;
* no word and no result while reset is held; input-word stability on the output (monitor);
* everything drained at the end;
* the stages' same-type collision outputs (``o_coll`` of the stage interface, read through a
  probe of the testbench, ``ita_tb_prs_probe_if``) against the collisions counted from the
  placement (below): over the run they are high in at least as many cycles as collisions were
  counted (a pass that waits keeps its output high for more than one cycle, and a word that
  also carries a header the model does not report, e.g. a truncated one, can collide at an
  earlier stage, so the totals are compared), and never at a stage where the chapter
  excludes a collision (the inner tag and the second extension header on Edge-switch, every
  stage on Lab-min).

.. list-table::
   :header-rows: 1

   * - run (plusargs)
     - what it covers
   * - ``corpus`` (+seed=1)
     - the corpus at every start lane (one frame per word start), then packed with shared
       words, then random lanes with 10% idle cycles, 80% output ready, result holds and
       credits returned 1-40 cycles late. Expected values are the corpus's; the model is
       checked against every corpus record (values and care masks; a difference fails the
       run). Requires 100 header stacks seen at every start lane.
   * - ``random`` (+seed=7 +frames=2000)
     - constrained-random stacks: every supported combination, IHL 5-15, extension headers
       up to 256 bytes, TCP data offset 5-15, MPLS multicast, IPv4 and IPv6 fragments first
       and later; 8% beyond the limits (third tag, inner 0x88A8, third label, third or fourth
       extension header); 12% with one header fault (checksum, version, IHL, length,
       truncation); sizes up to 2,048 bytes; random lanes, 10% idle cycles, 85% output ready,
       credits 1-20 cycles late, 5% result-hold cycles.
   * - ``collide`` (+seed=3 +frames=2000)
     - the smallest size of each random stack (half of them ending right after their last
       header), packed back to back, and on Edge-switch 50 pinned pairs of Ethernet / IPv6 /
       8-byte extension header frames placed so that their extension headers share a word;
       50% output ready in bursts of up to 8 cycles, result holds: same-type collisions while
       the output is back-pressured. Edge-switch requires at least 20 collisions within 10
       cycles of output back-pressure, and at least 20 of them at the first extension header
       (the pinned pairs); Lab-min requires none (a 128-bit word cannot carry bytes of one
       header type for two frames).
   * - ``backpressure`` (+seed=5 +frames=1000)
     - phase 1: 40% output ready in bursts up to 20 cycles, credits 1-80 cycles late and
       withheld in bursts, result holds up to 6 cycles; phase 2: output ready, credits 20-200
       cycles late and withheld for long bursts. Requires that the credits ran out and the
       input stalled.
   * - ``reset`` (+seed=11 +frames=800)
     - six resets at random cycles with words and results in flight (requires at least
       three to hit traffic), then a clean batch.
   * - ``latency`` (+seed=13)
     - full stack (Ethernet, two tags, two labels, IPv6 with two 8-byte extension headers,
       TCP) at every start lane on an idle parser: result cycle minus the cycle at which the
       frame's first word was taken, printed per lane as ``parse latency full stack: N
       cycles``. Asserted at most 10 on Edge-switch; printed only on Lab-min.
   * - ``coll_stage`` (+seed=19 +frames=40: pairs per stage)
     - a same-type collision constructed at each stage. Per stage 40 pairs: a tail frame
       that ends right after its headers (at least 60 bytes) and a head frame, both holding
       that stage's header (shape forced, fields random, no solver), placed so that the
       tail's last word carries the head's start and both have bytes that the stage reads in
       that word while no earlier stage has (start lanes searched with the bench's layout
       function, ``ita_prs_cov::coll_mask``, and pinned in the driver); the pairs of all
       stages in random order, packed, 50% output ready in bursts of up to 8 cycles, 3%
       result holds, credits 1-4 cycles late. Edge-switch: at each stage where the chapter
       allows a collision (Ethernet, outer tag, both MPLS entries, IPv4/IPv6, first extension
       header, TCP/UDP) at least 20 collisions within 10 cycles of output back-pressure,
       counted from the placement, every pair placed as planned, and the stage's collision
       output (probe) high in at least as many cycles as collisions were counted there. At
       the inner tag and the second extension header, and at every stage on Lab-min, the
       bench's search must find no colliding placement, count no collision and see no
       collision output. Words and results as in every run.
   * - ``rate`` (+seed=17 +frames=1200)
     - 1,200 back-to-back 64-byte frames (random stacks that fit 64 bytes), placed as the
       packer places them, output ready, credits returned the cycle after each result:
       asserted in cycles that no word waited and, on Edge-switch, that 1,200 frames were
       taken in 1,200 consecutive cycles and 1,200 results came in 1,200 consecutive cycles;
       printed as ``one packet per cycle: ...``.

Coverage read from the data files of the last runs (``make test TB=prs``, each run's file on
its own): on Edge-switch the tags x labels x lane cross is hit in all 72 bins and the L3 x
extension x L4 x lane cross in 104 of 216 bins, which are all its possible bins (no extension
header or L4 without an IP header, no extension header after IPv4), in each of ``corpus``,
``random``, ``backpressure`` and ``collide``. Collisions by stage (first colliding stage of a
word, see below): ``corpus``, ``random``, ``backpressure`` and ``reset`` show them at
Ethernet, the outer tag, the first label, IPv4/IPv6 and TCP/UDP, never at the second label or
the first extension header; ``collide`` adds the first extension header (its 50 pinned
pairs); ``coll_stage`` shows 40 to 50 at each of the seven stages where the chapter allows
one, the second label included, all under output back-pressure. No run shows one at the inner
tag or the second extension header. On Lab-min the crosses are hit in every bin of lanes 0 and
1 (18 and 26); bins of lanes 2 to 7 do not exist there, and there are no collisions.

Measured figures (``make test TB=prs``, runs ``latency`` and ``rate``): full-stack parse
latency 9 cycles at start lanes 0-3 and 10 cycles at lanes 4-7 on Edge-switch (target at most
10), 14 cycles at both lanes on Lab-min (no target); one frame taken and one result issued per
cycle over 1,200 cycles on Edge-switch; one word per cycle, no stall, on Lab-min.

Cover points (``ita_prs_cov``): covergroup ``cg_stack`` (tags 0-2 x labels 0-2 x start lane;
L3 none/IPv4/IPv6 x extension headers 0-2 x L4 none/TCP/UDP x start lane; shared word) and
``cg_coll`` (same-type collision by stage x output back-pressure), collected with
``--coverage-user`` into ``$(BUILD)/test/prs_<cfg>/<run>.dat`` (read with
``verilator_coverage``; a failing run also writes its data, as it ends with ``$finish``).
Counters beside them are printed at the end of each run (stacks seen, stacks seen at every
lane, shared words, collisions by stage, with back-pressure by stage, the collision probe's
cycles by stage); ``corpus``, ``collide`` and ``coll_stage`` check some of them. A collision
is counted from the placement: two frames in one word both with bytes that one stage reads
(Ethernet 0-13, a tag 0-3, a label 0-4, IPv4 its header, IPv6 0-39, an extension header 0-3,
TCP 0-13, UDP 0-3) in that word, counted once per word, at the first such stage in chain
order: the head frame is held there and every later stage sees the word once per frame
(chapter, "Same-type collision"), so a later overlap in the same word is no collision.

Aggregator testbench (dv/tb/ing)
--------------------------------

``ita_ing`` with one receive-MAC model per port in its own clock (``+rx_ps``; port p runs at
``rx_ps + 3*p`` ps with its own phase, so the ports are mutually asynchronous), the core clock
(``+core_ps``), the control clock (``+ctrl_ps``), the CPU inject model (16-byte inject header of
the package), a core-bus ready generator (the parser side) and a monitor on the core bus. The
expected frames come from the rules of the specification: receive disabled or the init sweep
not done: dropped as ``DROP_RX_DISABLED``; below 60 bytes: ``DROP_RUNT``; longer than the port
maximum: truncated to it and marked ``err`` and ``err_trunc``; tuser on the last beat: marked
``err``; inject header stripped, its fields in the metadata, an invalid header dropped as
``DROP_INJECT_HEADER``, an injected payload above the largest frame truncated and marked.
Idle MAC and inject beats carry random data. The inject model puts each beat on the stream
right after a rising edge of the control clock (it samples tready at the falling edge before
the edge that takes the beat; a beat changed between edges, e.g. by a call that comes from a
core-clock edge, could be taken twice, which the model avoids). A MAC model comes out of a
reset of its port idle for 8 beats before its next frame, also when the reset fell into the gap
between two frames; the inject model gives up the frame it is sending when the control-domain
reset is low (the CPU shares that domain) or when a test pauses it, and goes on two control
cycles after. A table-access agent (``ita_ing_ta``) drives the aggregator's table-access port
(random field values between requests) and checks the response bus in every run. Every reset
that a test applies is changed right after a rising edge of its own clock and held low for at
least the minimum reset length of the integration chapter ("Resets": two cycles of the
block's slowest clock; the environment computes it from the clock plusargs).

Checks in every run: every frame byte-exact, in order per source, with source port, length,
inject fields, error marks and a timestamp not after its start word was taken and not before
the frame was complete at its source (its last beat; for a frame truncated at the port maximum
its first beat); the drop events per reason equal the expected ones in
count and in bytes (overflow drops: exactly the frames that did not come out, in the runs that
overflow); receive events per source equal to the frames that came out (count and bytes); the
drop interrupt in exactly the cycles of a drop event; core-bus protocol (at most one start and
one end per word, start lane and end byte inside the word, error marks only with an end, the
word held while not taken); the table-access bus (interfaces chapter, table-access bus;
aggregator chapter, "Table TBL_ING_PORT"): a request for ``TBL_ING_PORT`` answered exactly one
cycle later, once, with its tag, ``err`` set for a write or an index above the CPU port and
clear otherwise, reserved bits 127:34 zero in an answer without ``err``; a request for another
table not answered; the response bus all zeros between responses. Where a reset of a source
lets frames be lost (the reset runs), a frame still expected at the reset may instead come out
at its announced length marked ``err`` without ``err_trunc``, with its metadata and its first
row (one core word of bytes) exact; only such frames are accepted that way.

.. list-table::
   :header-rows: 1

   * - run (plusargs)
     - what it covers
   * - ``linerate`` (+seed=1 +frames=400)
     - 400 64-byte frames per port, tvalid held high from frame to frame, nominal clocks
       (390.625 MHz ports, 625 MHz core), core bus always ready: zero drops; a ready cycle
       without a word while two sources have a frame waiting (from its last beat plus the
       latency the aggregator chapter gives, +3 cycles) or inside a frame fails the run; the
       ready cycles with a frame waiting that long are printed. Lab-min runs two ports (four
       ports at line rate exceed a 128-bit core at 625 MHz).
   * - ``ratio`` (+seed=2 +frames=300 +rx_ps=2000 +ctrl_ps=4000)
     - as ``linerate`` with 500 MHz port clocks and a 250 MHz control clock.
   * - ``mixed`` (+seed=3 +frames=150)
     - mixed sizes (60 to the port maximum, 2% jumbo where allowed), 5% runts, 5% oversize on
       two ports whose maximum is programmed to 1,000 and 300 bytes, 5% MAC errors, gaps of
       0-6 beats (Lab-min 0-40 and at most half load), 2% idle beats inside frames, 90%
       core-bus ready in bursts of up to 6 low cycles; then receive disabled on the last
       port (every frame counted as receive disabled), then enabled again.
   * - ``mixed_slowrx`` (+seed=4 +frames=100 +rx_ps=3300 +core_ps=1900 +ctrl_ps=7000)
     - as ``mixed`` with 303 MHz ports, a 526 MHz core and a 143 MHz control clock.
   * - ``overflow`` (+seed=5)
     - port 0 sends 1,000-byte frames back to back while the core bus is held not ready
       (port 1 sends three frames beside it): the frames of port 0 that come out are the
       first ones sent, byte-exact, at least as many as the FIFO's rows hold and at most
       that plus 8 rows; every other frame is exactly one overflow drop event with its bytes;
       none of port 1's frames is lost.
   * - ``inject`` (+seed=6 +frames=100)
     - CPU inject frames in pipeline and directed mode with trace flag and id; invalid
       headers (mode 0 or 3, a pipeline port that is not a MAC port, a directed port above the
       CPU port, a queue at or above the queues per port, a frame ending on the header's first
       beat); payload runts; payloads above the largest frame; tvalid gaps (70% valid); MAC
       traffic on two ports; 90% core-bus ready.
   * - ``packer`` (+seed=7 +frames=40)
     - every MAC port and the inject port hold up to a quarter FIFO of 60-300-byte frames
       while the core bus is held not ready; after the release: one word in every ready
       cycle while two sources hold frames or a frame is in progress, and every frame starts
       on the lane right after the previous frame's end.
   * - ``reset`` (+seed=8 +frames=80)
     - reset under traffic: one port's receive domain reset in the middle of a frame while
       every port sends (other ports lose nothing; that port's earlier frames may be lost or
       come out at their announced length marked ``err``; the cut frame never comes out;
       its frames after the reset all come out), then the core reset under traffic (what was
       in flight may be lost; the bus restarts clean), frames while the init sweep is not
       done again (``DROP_RX_DISABLED``; an injected frame waits with tready low), then
       frames after the init sweep. Both resets held at least the minimum reset length.
   * - ``tbl`` (+seed=9 +frames=40)
     - table ``TBL_ING_PORT`` through the table-access port, idle and under traffic. Idle:
       every source reads rows 0, frames 0, ``rx_enable`` 1, ``evt_lost`` 0, the same with
       the read-and-clear flag (the table ignores it); writes of every index, reads and writes
       of indices above the CPU port (NPORTS + 1, random, the largest index 0xFFFFF, and 256
       plus a source) answer ``err``; seven other table ids are not answered. ``rx_enable``:
       ports disabled at random four times, the field as driven, 1 for the CPU port. Core bus
       held not ready while every MAC port and the inject port send up to 12 frames of 60-300
       bytes, with reads, writes, out-of-range and other-table accesses at random intervals:
       at every read ``frames`` at most the frames committed less those started and ``rows``
       at most the rows committed less those of the frames ended; settled: a second read
       equal, per source ``frames`` at most the frames sent, ``rows`` at most all its rows and
       at least the rows of its last ``frames`` frames (frames of a source are scheduled in
       order), and the frames scheduled over all sources between 6 (the frame queue's four
       entries and the row reader's current and next frame) and 11 (plus at most five frames
       ended in the row register, accumulator and output slice); release at 70% ready: no
       counter rises while nothing arrives, all 0 after the drain. Mixed traffic on every
       port (60-1,518 bytes) and 80%-valid injection at 90% ready with random accesses: the
       bounds at every read, 0 after the drain. A storm of 1,500 one-beat runts on each of
       three ports at once (tvalid held high): every runt is counted (the packets of the
       bulk drop events add up to the runts sent, 8 bytes each), ``evt_lost`` reads 0 on
       every source through reads with read-and-clear and after a reset of a storming port
       (minimum length), after which the port's frames come out again.
   * - ``reset_inj`` (+seed=10 +frames=60)
     - reset of the inject port's own domain (control clock) under traffic: every MAC port
       sends (Lab-min at half load) and the CPU model injects valid frames (pipeline and
       directed) back to back at 90% ready; three control-domain resets of the minimum length
       plus 0-4 control cycles: the first and third right after a beat other than the last
       was taken (each must cut an injected frame), the second while an injected frame of
       1,200 bytes or more is in progress on the core bus (first word just taken, the bus 25%
       ready and the MAC ports at a tenth of their load meanwhile). Every MAC frame comes out;
       CPU frames still expected at a reset may be lost or come out cut (rule above); the
       frame in progress at the second reset must come out completed with filler rows at its
       announced length, marked ``err`` (chapter, "Hazards"); every frame injected after a
       release comes out byte-exact; no drop event; then a clean batch.
   * - ``reset_multi`` (+seed=12 +frames=25)
     - resets of several domains at once in random order, four rounds under traffic (all
       MAC ports and the inject port): a random set of two or more domains (the core in rounds
       1 and 3, the control clock in rounds 0 and 3, one to three MAC ports), each asserted at
       a random offset of 0-10 of its own cycles, all low together, each released 0-15 of its
       own cycles later in random order, every one held at least the minimum reset length.
       A reset source's frames still expected at its assertion may be lost or come out cut;
       the other sources lose nothing unless the core is reset, in which case what is in flight
       may be lost, no word is offered from the second core cycle in reset on, init done is
       low until all domains are released (the models pause meanwhile), and the bus restarts
       clean; every frame sent after the releases comes out byte-exact; no drop event. Round
       2 (no core reset) sends frames of 900 bytes and more and begins its resets while a
       frame of one of its MAC ports is in progress on the core bus (bus 25% ready, ports at a
       tenth of their load): that frame must come out completed with filler rows, marked
       ``err``. The order of assertion and release is printed per round.

Measured figures (``make test TB=ing``): the ``packer`` run prints the ready cycles with
frames waiting or a frame in progress and the idle ones among them (Edge-switch 683 such
cycles, Lab-min 187, none idle; 224 of 225 and 14 of 15 starts on the lane after the previous
end). The ``linerate`` and ``ratio`` runs print the same count: on
Edge-switch it is zero (every one-word frame left within the stated latency, so the check was
not triggered there), on Lab-min it counts the cycles inside the four-word frames (2,400 and
1,800), none idle. The ``tbl`` run prints the frames scheduled over all sources with the core
bus held (Edge-switch 8, Lab-min 6) and the storm (4,500 runts on three ports in 2,404 core cycles, all 4,500 counted, Lab-min;
the Edge-switch run of this release was not repeated after the change of the event path). The reset runs
print the frames that came out cut: ``reset`` none, ``reset_inj`` and ``reset_multi`` one per
configuration, each with filler rows.

Not covered
-----------

* The parser's register mask is tested only as shipped (``0x1FD``); other masks are not built.
* ``ita_hdr_stack::fill_urandom()`` and ``randomize()`` are kept in step by hand; no run
  compares their distributions.
* Coverage is read from the data files of a run, not merged over runs, and no threshold is
  enforced on the covergroups (the counters that ``corpus``, ``collide`` and ``coll_stage``
  require are enforced). The random runs (``corpus``, ``random``, ``backpressure``,
  ``reset``) never produce a collision at the second MPLS label or at the first extension
  header on Edge-switch (data files of the last runs); those come only from the constructed
  pairs of ``collide`` (first extension header) and ``coll_stage`` (every stage).
* The collision probe is compared with the bench's count as totals (per stage only in
  ``coll_stage``, whose frames carry no header the model leaves out); it reads the parser's
  internal collision vector by name, so a renamed signal breaks the build, not a check.
* The aggregator's latency figures are not asserted as such; they only bound when a frame
  counts as waiting in the rate check.
* ``TBL_ING_PORT`` ``rows`` and ``frames`` under traffic are checked against upper bounds
  from the bench's counts, exactly only when idle; with the core bus held the scheduled frames
  are checked against the 6-11 that the chapter's structure allows, not against one figure
  (the chapter does not fix the pipeline's occupancy). The read data of an answer with ``err``
  is not checked (the chapters do not fix it). ``evt_lost`` after a core reset is not checked
  (the chapter says it is sticky until the port's reset). The CPU port's ``evt_lost`` is only
  seen at 0 (its stream waits instead of losing an event).
* A MAC that idles inside a frame while its port's reset is released is not sent (a known
  limitation of the aggregator chapter); the models pause at a core reset and start new
  frames after it (the inject port would take the rest of a held frame as a frame, a stated
  limitation). Frames whose first beat falls before the port's maximum length is received
  again after a port reset (dropped as receive disabled by the chapter's rule) are avoided by
  the MAC model's 8 idle beats after a reset, not measured.
* Resets of single clock domains shorter than the minimum length are not applied (the
  integration chapter excludes them).

Deliberate test bugs
--------------------

Mutants: deliberate bugs planted by hand in a copy of the RTL outside the repository, never in
the product, each built and run once in this state of the work to show that a new check can
fail. Not part of ``make test``.

.. list-table::
   :header-rows: 1

   * - mutant (copy of the RTL)
     - run
     - result
   * - ``ita_ing_tbl``: index check ``<=`` instead of ``<`` (index NPORTS + 1 accepted)
     - ``tbl``
     - fails (err 0 for index NPORTS + 1); ``reset`` passes
   * - ``ita_ing_tbl``: ``evt_lost`` read as 0
     - ``tbl``
     - failed (evt_lost 0 after the storm) with the earlier event path, which lost events
       under the storm; with the counting slots ``evt_lost`` always reads 0, so this mutant
       is now equivalent and was not run again
   * - ``ita_ing_tbl``: ``frames`` plus one when a source holds more than 40 rows
     - ``tbl``
     - fails (frames above the committed ones); ``reset`` passes
   * - ``ita_ing_tbl``: answer tag flipped by index bit 3
     - ``tbl``
     - fails (tag mismatch); ``reset`` passes
   * - ``ita_ing_rdr``: a frame aborted by a source reset not marked ``err``
     - ``reset_inj``, ``reset_multi``
     - both fail; ``reset`` passes
   * - ``ita_ing_inj``: header state not reset
     - ``reset_inj``
     - fails (also ``inject`` and ``reset``: the random initial state shows it at once)
   * - ``ita_prs``: collision output of the second MPLS stage tied to 0
     - ``coll_stage``
     - fails (wrong second label in the results); ``collide``, ``random``, ``backpressure``
       pass
