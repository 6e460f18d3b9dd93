Instruction fetch
=================

The fetch path of a core complex is a per-core L0 line buffer (``nj_l0``) in front of one
L1 instruction cache shared by all harts (``nj_l1_icache``). The L1 refills over the L1
refill manager port of the narrow AXI interconnect, which reaches TCDM-resident code and
external memory alike. The ports and the protocols between core, L0 and L1 are fixed in the
interfaces chapter (instruction fetch, narrow AXI4); this chapter gives the internals, the
exact timing and the behaviour a unit bench can check.

Files: ``rtl/fetch/`` (list ``rtl/fetch/fetch.f``), checkers in ``dv/assert/fetch/``.

Terms and derived parameters
----------------------------

* A *line* is 32 bytes (``nj_pkg::LineBytes``), eight 32-bit instruction words. A *line
  address* is ``addr[31:5]`` (27 bits, ``nj_line_addr_t``). In ``nj_l1_rsp_t.data`` word
  ``j`` of the line (byte address ``{line, j[2:0], 2'b00}``) is ``data[32*j +: 32]``.
* L1 sets ``Sets = Cfg.L1Bytes / (32 * Cfg.L1Ways)``; index ``IdxW = log2(Sets)``; tag
  ``TagW = 27 - IdxW``. The set index of a line is ``line[IdxW-1:0]``, the tag
  ``line[26:IdxW]``.

==========================  ===========  =============
parameter                   edge_main    sensor_node
==========================  ===========  =============
L0 lines (``L0Lines``)      4            4
L1 size, ways               8 KiB, 4     2 KiB, 2
L1 sets, index, tag bits    64, 6, 21    32, 5, 22
L1 miss entries             4            2
L0 ports of the L1          8            2
==========================  ===========  =============

Elaboration checks: ``NumHarts`` 1 to 8, ``L0Lines`` 2 to 8, ``L1Ways`` a power of two
from 1 to 8, ``Sets`` a power of two of at least 2, ``L1MissEntries`` 1 to 8.

L0 line buffer (``nj_l0``)
--------------------------

Storage
^^^^^^^

``L0Lines`` fully associative entries, all in flops. Each entry has a state, a line
address (tag), 256 data bits, an ``err`` bit and a ``pf`` bit (allocated by a prefetch and
not yet hit):

============  ==============================================================
state         meaning
============  ==============================================================
Invalid       free
Queued        reserved; its request has not yet entered the L1 request register
Requested     its request is in the request register or accepted by the L1;
              exactly one response is due
Valid         holds the line (or an error line when ``err`` is set)
============  ==============================================================

A line is *present* when an entry that is not Invalid holds its address. At most one entry
holds a given line, so at most one request per line is ever in flight from one L0.

Lookup and hit
^^^^^^^^^^^^^^

The core's fetch stage drives ``fetch_req_i`` (valid and PC) from its own register. In the
same cycle the L0 compares ``addr[31:5]`` with every Valid entry and answers
combinationally: ``fetch_rsp_o.valid`` is high on a hit, ``instr`` is word ``addr[4:2]``
of the hit line and ``err`` is the entry's ``err`` bit. ``addr[1:0]`` is ignored. This is
the one combinational inter-unit answer the interfaces chapter allows; the path is a 27-bit
compare per entry, an 8:1 word select per entry and a one-hot entry select. On a miss
``valid`` is low and the core holds the PC and retries every cycle; ``instr`` and ``err``
are meaningful only with ``valid``. While ``flush_i`` is high or a flush is in progress
(below) no lookup hits. The core complex presents ``valid`` only while the core's sleep register is
clear, so the L0 of a sleeping hart starts no demand request and no prefetch.

An error line (``err``) answers like a hit with ``err`` high; the core raises an
instruction access fault only if it executes that word. The line stays in the L0 until it
is replaced or flushed, so every fetch from it returns ``err``.

Allocation, prefetch and requests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At most one entry is allocated per cycle, decided from the lookup of the current PC line
``L``:

1. Demand: ``L`` is not present. An entry is allocated for ``L`` with ``pf = 0``.
2. Otherwise, prefetch of ``L+1`` when ``L+1`` is not present, ``L+1`` lies in the same
   4 KiB page as ``L`` (the L0 never prefetches across a page boundary, so it never reads a
   region it was not pointed at), and either the entry of ``L`` is Queued or Requested (the
   core is waiting for ``L``) or the fetch hits ``L`` whose entry has ``pf = 1``. The new
   entry gets ``pf = 1``. This is tagged next-line prefetch: a miss requests the missed
   line and, in the next cycle, the next line; the first hit on a prefetched line requests
   the line after it, so straight-line code stays one line ahead of use.
3. The first hit on an entry with ``pf = 1`` clears ``pf`` once the next line is present,
   is allocated in that cycle, or lies in another page. If no entry can be allocated, ``pf``
   stays set and the prefetch is tried again on the next hit.

Victim: the lowest-numbered Invalid entry, else the least recently used Valid entry other
than the one hit in this cycle and outside the running loop (below). Queued and Requested
entries are never replaced, which is
how an entry is reserved for every response before its request is sent. When there is no
victim nothing is allocated and the core keeps retrying. Recency is a true LRU order (an
age matrix); an entry is *used* when it is hit and when it is allocated (allocation makes
it the most recent).

Running loop. A hit on a line lower than the line of the previous hit records the running
loop: the lines from the hit line to the previous hit line, or to the line before it when
the previous hit line was hit in one cycle only right after its predecessor (that is the
core's fall-through fetch past the backward branch, which decode redirects one cycle
later). Only a loop of at most ``Cfg.L0Lines`` lines is recorded: a longer one is served
by the next-line prefetch as straight-line code is. A hit outside the range, a flush or a
reset ends it. Lines of the running loop are never the victim of a prefetch (the prefetch
waits, its ``pf`` mark stays set). A demand miss takes a line of the running loop only when
no other line can go and the same line also missed in the previous cycle, so the one-cycle
fall-through fetch never replaces the loop's first line. A loop of up to ``Cfg.L0Lines``
lines therefore runs from the L0 after its first iteration (the fetch bench measures zero
misses and zero stall cycles in iterations three to six of a four-line loop, and one miss of
three stall cycles per iteration for a six-line loop), and a real exit from a loop that fills
the L0 pays one extra cycle on its first miss.

The request register (``l1_req_valid_o``, ``l1_req_o``) is a flop pair. When it is empty
or its request is accepted in this cycle (``l1_req_ready_i``), it loads, in this order: a
Queued entry with ``pf = 0`` (lowest index first), a Queued entry with ``pf = 1``, or the
entry allocated in this cycle (bypass: the request leaves in the cycle after the miss).
The loaded entry becomes Requested; an allocated entry that is not loaded becomes Queued.
``valid`` and the address stay stable until accepted.

A response (``l1_rsp_i.valid``) whose address matches a Requested entry writes the line,
its ``err`` bit and the Valid state; responses are never back-pressured. A response that
matches no Requested entry is ignored (the checker flags it). When the core's fetch waits
for that entry's line (the entry matches the fetch PC's line and is not yet Valid), the
response is forwarded to the core in its arrival cycle: ``fetch_rsp_o`` is valid with word
``addr[4:2]`` of ``l1_rsp_i.data`` and ``err`` = ``l1_rsp_i.err``. The forward comes from
the L1's response register and uses the entry comparison that writes the line, so it adds
a 256-to-32-bit word select beside the hit path, not a tag compare. A forward is not a hit
for the running loop, recency and ``pf`` bookkeeping; the line is hit from the next cycle
on.

``l0_miss_o`` is a registered pulse, one per demand allocation (case 1).

Flush (``fence.i``)
^^^^^^^^^^^^^^^^^^^

``flush_i`` is a level from the core, held until ``flush_done_o``. The L0 moves through
these states (registered):

=========  ========================================================================
state      action
=========  ========================================================================
Idle       lookups and allocation enabled; ``flush_i`` high moves to Drain
Drain      no allocation, no hits; Queued entries return to Invalid (never sent);
           waits until the request register is empty and no entry is Requested
           (every response due has arrived); then every entry becomes Invalid
L1         ``l1_flush_req_o`` high (a flop); waits for the ``l1_flush_ack_i`` pulse
Done       ``flush_done_o`` high for exactly one cycle
Release    waits for ``flush_i`` low; behaves as Idle once ``flush_i`` is low
=========  ========================================================================

``l1_flush_req_o`` falls in the cycle after the ack pulse. Allocation is also suppressed in
any cycle in which ``flush_i`` is high.

L1 instruction cache (``nj_l1_icache``)
---------------------------------------

Organization
^^^^^^^^^^^^

Per way two single-port SRAMs (``nj_tech_sram_sp``), both ``Sets`` words deep:

* data ``u_data_sram``: 256 bits, the line (word ``j`` at ``[32*j +: 32]``);
* meta ``u_meta_sram``: ``TagW + 9`` bits, ``{data_par[7:0], tag_par, tag}``, where
  ``data_par[j]`` is the even parity (XOR) of data word ``j`` and ``tag_par`` the even
  parity of the tag.

At edge_main a data array is 64 x 256 (one ``fakeram7_64x256`` macro per way under
``NJ_TECH_ASAP7``) and a meta array 64 x 30 (flops). Instance paths for fault injection
with ``inject_flip``: ``gen_way[w].u_data_sram`` and ``gen_way[w].u_meta_sram``.

Valid bits and prefetch marks (``Sets x Ways`` each) and the replacement state are flops
with reset, so a flush clears all valid bits in one cycle. Replacement is tree pseudo-LRU
per set (``Ways-1`` bits; none for one way): the victim is the lowest-numbered invalid
way, else the way the tree points at. The tree is updated to point away from a way on a
clean L0 hit and on a refill write into that way.

Lookup pipeline
^^^^^^^^^^^^^^^

The arbiter ``nj_rr_arbiter`` has ``NumHarts + 1`` requesters: L0 port ``i`` at index
``i`` and the L1's own prefetch register at index ``NumHarts``. One lookup per cycle.

* **s0 (grant and SRAM read).** Requests are masked to zero unless lookups are allowed:
  the flush state is Idle, no refill write takes this cycle (below), and the number of
  free miss entries is larger than the number of lookups in s1 (0 or 1), so a lookup that
  misses always finds a miss entry. ``l0_req_ready_o[i]`` is the one-hot grant for port
  ``i``: the only combinational path from an L0's valid to a ready is this arbiter. The
  granted set index addresses every way's data and meta SRAM; the line address and the
  requester are registered into s1.
* **s1 (compare and select).** For each way: ``match = valid & (tag == s1 tag) &
  tag parity good`` and ``hit = match & every data word's parity good``. A way whose tag
  parity fails is invalidated (its valid bit cleared at the end of s1), whatever line was
  looked up. If a matching way's data parity fails (any of the eight words), the way is
  invalidated and the lookup is treated as a miss. A clean hit of an L0 lookup loads the
  response register; a miss goes to the miss entries.
* **Response register.** ``l0_rsp_o[i]`` is ``{valid_q[i], addr_q, data_q, err_q}``: the
  line, address and error are shared by all ports, the valid bit is per port. A response
  is a one-cycle pulse on every port in its requester mask.

Miss entries, merging and refill
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``Cfg.L1MissEntries`` entries, each with a state, line address, requester mask (one bit
per L0 port), beat counter, sticky error and a 256-bit line buffer:

============  ==================================================================
state         meaning
============  ==================================================================
Free          unused
ArQueued      allocated; its AR is not yet in the AR register
WaitR         AR sent; collecting R beats
Write         all four beats in; waits for the write cycle
Respond       written (or error); the response is sent in this cycle
============  ==================================================================

A missing lookup in s1 first compares its line with every entry that is not Free. On a
match it *merges*: the requester's bit is OR-ed into that entry's mask (a prefetch lookup
adds no bit). Otherwise the lowest-numbered Free entry is allocated with the line and a
mask of the requester alone (empty for a prefetch lookup). Because all requests for a line
merge into one entry, a line is refilled once however many cores miss on it, and the
response reaches every L0 that asked in the same cycle.

AR: one register (``axi_req_o.ar``, ``ar_valid``). When it is empty or accepted it loads
the lowest-numbered ArQueued entry, or else the entry allocated in this cycle (bypass).
The burst: ``id`` = miss entry index (zero-extended to 8 bits), ``addr = {line, 5'b0}``,
``len = 3``, ``size = 3`` (8 bytes), ``burst = INCR``, ``cache = 4'b0010``, ``prot =
3'b101`` (privileged instruction access), ``lock = 0``, ``qos = 0``. At most one burst per
miss entry is outstanding, so R beats of different entries may interleave. ``r_ready`` is
always high: every burst has its line buffer reserved. ``aw_valid`` and ``w_valid`` are
always low and ``b_ready`` high (the L1 never writes).

R: a beat with ``id`` = ``e`` writes beat ``k`` (its count in that burst) into
``line[64*k +: 64]`` of entry ``e``; SLVERR or DECERR sets the entry's error.
After the fourth beat (``last``) the entry moves to Write.

Write cycle: when an entry is in Write (the lowest-numbered one is taken), no lookup is
granted in s0 in that cycle (the signal comes from the entry state flops). Without an
error, the victim way of the set is written (data and meta with freshly computed parity),
its valid bit set and the pseudo-LRU updated. With an error nothing is written or
allocated. If s1 is empty in the write cycle and no entry is in Respond, the entry loads
the response register in the write cycle itself, from its line buffer (a register): its
line, address and error to every port in its mask (an empty mask sends nothing), and the
entry becomes Free. Otherwise (s1 holds a lookup, whose hit response or merge into this
entry is decided in this cycle) the entry moves to Respond; in the next cycle s1 is empty
(nothing was granted in the write cycle), so the Respond entry loads the response register
and becomes Free.

A lookup in s1 during the write cycle read the SRAMs before the write, so for the line
being written it misses and merges into the entry, which then responds from Respond and
still includes it in the response. A lookup granted after the write cycle reads the written
line. Hence a line is never in two ways and never in the cache and a miss entry at once,
except for this one merge window.

Next-line prefetch (L1)
^^^^^^^^^^^^^^^^^^^^^^^

Tagged next-line prefetch. Each way has a *prefetch mark* (flops beside the valid bits),
set when a refill is written for an entry whose mask is still empty (no L0 asked for the
line: it was brought in by the prefetch) and cleared by the first L0 hit on the way. The
prefetch register is loaded with line ``L+1`` when an L0 lookup of line ``L`` misses in
s1 (allocating or merging) or is the first L0 hit on a marked way, provided ``L+1`` is in
the same 4 KiB page and the register is empty or granted in this cycle (otherwise the
prefetch is dropped). The prefetch register takes its turn in the round-robin arbiter.
Its lookup sends no response: on a hit nothing happens (no replacement update); on a miss
it merges (no mask bit) or allocates an entry with an empty mask, which refills the line
into the cache. A prefetch lookup never starts another prefetch. A refill error of a
prefetched line is dropped silently unless an L0 has merged into the entry, in which case
that L0 receives the error line. A flush clears the prefetch register.

Since each L0 also requests ``L+1`` itself, the L1 stays about one line ahead of the L0's
own prefetch on straight-line code.

Flush
^^^^^

``l0_flush_req_i[i]`` are levels, ``l0_flush_ack_o[i]`` registered pulses.

=========  ======================================================================
state      action
=========  ======================================================================
Idle       any ``l0_flush_req_i[i] & !l0_flush_ack_o[i]`` moves to Drain
Drain      no lookups granted, prefetch register cleared; waits until s1 is empty
           and every miss entry is Free (outstanding refills finish and respond)
Clear      every valid bit cleared in this one cycle; ``l0_flush_ack_o[i]`` pulses in
           the next cycle for every port whose request is high in this cycle
=========  ======================================================================

The Idle condition masks a port in its ack cycle, since the L0 lowers its request in the
cycle after the ack. Requests raised while a flush drains are served by that flush:
refills that may have read memory before the requester's stores finish before the clear,
and none starts until after it.

Errors
^^^^^^

* Refill error (SLVERR or DECERR on any beat): the line is not allocated; the requesters
  receive ``err = 1`` (data undefined). Their L0s keep the error line; the core faults
  only if it executes from it.
* Parity error on a tag or on a data word of the hit way: the way is invalidated and the
  lookup refills the line (a miss). No error is reported to the core.

Performance event ``l1_miss_o``: a registered pulse per L0 lookup that misses in s1
(allocating or merging); prefetch lookups do not count.

Idle state ``idle_o`` (a register, for the power controller; power chapter, hart status):
high when in the previous cycle no L0 presented a request or a flush request and the L1
had no lookup in s1, no prefetch waiting, no busy miss entry, no response to send and no
flush in progress. A refill AR comes only from a miss entry, so once ``idle_o`` is high and
no L0 looks up, no refill can start.

Latency (no contention)
-----------------------

Cycle 0 is the cycle the core presents a PC that misses in the L0. ``d`` is the number of
cycles from the AR handshake to the first R beat; the four beats are back to back.

======================================  ==================  ==========================
event                                   cycle               note
======================================  ==================  ==========================
L0 hit                                  0                   combinational
``l1_req_valid_o``, granted (s0)        1
s1 compare                              2
``l0_rsp_o`` valid (L1 hit)             3                   L1 hit latency 2 cycles
fetch answered (forward of the          3                   L0 miss penalty 3 cycles
response), after an L1 hit
``ar_valid`` (L1 miss), accepted        3
R beats                                 3+d .. 6+d
write cycle                             7+d
``l0_rsp_o`` valid (L1 miss)            8+d                 L1 miss latency 7+d
fetch answered (forward), after an      8+d                 L0 miss penalty 8+d
L1 miss
======================================  ==================  ==========================

The miss rows assume s1 is empty in the write cycle (no lookup granted in the cycle
before it); otherwise the response and the forward come one cycle later. L1 hit latency is
counted from the request handshake to the response valid cycle (2); L1 miss latency
likewise (``7 + d``). A lookup that merges into an entry receives the
entry's response, at least two cycles after its own handshake. Back-to-back L0 hits
sustain one instruction per cycle; L1 hits sustain one lookup per cycle across all ports.

Throughput limits: one L1 lookup per cycle; up to ``L1MissEntries`` refills outstanding;
lookups stall (ready low) while every free miss entry could be claimed by the lookup in
s1, for one cycle per refill write, and during a flush. The L0 keeps at most ``L0Lines``
requests outstanding.

Timing
------

All outputs of both modules leave flops, except ``fetch_rsp_o`` (same-cycle hit) and
``l0_req_ready_o`` (the arbiter grant, a function of the L0 request flops and the L1's own
state). The L1's AXI outputs are flops or constants. Long paths: the s0 arbiter into the
SRAM address, and s1 from the SRAM outputs through tag compare, parity and the 4:1 line
select into the response register and the miss-entry merge.

Synthesis (``syn/fetch/config.mk``: OpenROAD flow synthesis with the slang front end,
edge_main, ``NJ_TECH_ASAP7``: four ``fakeram7_64x256`` data macros, meta arrays in flops)
and OpenSTA (``syn/fetch/sta.tcl``) at the ASAP7 slow corner, 2.0 ns clock, port delays
from ``syn/fetch/nj_l1_icache.sdc``, ideal clock and no wire load before placement:
52,988 cells, 13,896 square micrometres; worst path from a miss-entry state flop through
the write-cycle address select and the 64-entry meta array read multiplexer into the
meta read register, 1.21 ns, slack +0.78 ns; the worst s1 path, from a data macro output
through parity and hit into the prefetch marks, is 1.20 ns (slack +0.79 ns). No
violating path.

Layout screen of the sensor_node partition ``nj_l1_icache`` (the flow's synthesis of
``syn/pnr/nj_l1_icache``, then OpenSTA at the slow corner with the partition's SDC and
250 ps of clock latency on every internal register clock pin, the ports still
referenced to the clock root, as after clock-tree synthesis): no violation. Worst +111.3 ps
at ``axi_req_o`` (``ar_valid`` from the miss handler's flop through an inverter and a
buffer), ``l0_rsp_o`` +124.2 ps, ``l0_flush_ack_o`` +153.6 ps, ``l1_miss_o`` +160.9 ps,
``l0_req_ready_o`` +612.0 ps (due at 1400 ps); internal endpoints +535.3 ps or more.
Without the latency the worst is +361.3 ps (partition table of the integration chapter).
The routed netlist has no smoke test: the fetch bench injects parity errors through the
L1's SRAM models, which the netlist does not contain.

Checkers
--------

``nj_l0_checker`` and ``nj_l1_icache_checker`` (``dv/assert/fetch/``, bound to every
instance from ``nj_fetch_bind``, listed in ``assert.f``; instantiate ``nj_fetch_bind`` once
in a bench) check:

* L0: the L1 request is held and stable until ready; one-hot (or zero) current-line match,
  response match, allocation victim, queued request and LRU victim; no line in two
  entries; every L1 response matches a Requested entry; a hit only for a valid fetch;
  ``flush_i`` held until ``flush_done_o``; ``flush_done_o`` and the L1 ack are pulses in
  order; no L1 request while ``l1_flush_req_o`` is high.
* L1: per port the request is held and stable until ready and ready comes only with
  valid; one-hot arbiter grant, s1 hit way, merge match, responding entry and R-beat
  target; a missing lookup always finds its entry or a free one; no lookup in a write
  cycle; a refill response only with s1 empty, never with a hit response; the clear only
  after the drain; ack only to requesting ports, as a pulse; AR held and stable until
  ready, 4 beats of 8 bytes, INCR, line aligned, ID below ``L1MissEntries``; every R beat
  belongs to an entry waiting for it; no AW or W, R always ready.
* L1 scoreboard (immediate assertions): per port at most one request per line
  outstanding, every response answers an outstanding request of that port (so the
  response to merged requests reaches each requester once), at most ``L1MissEntries``
  bursts outstanding.

Limitations
-----------

* A loop of more than ``Cfg.L0Lines`` lines misses in the L0 at its head in each
  iteration and is served by an L1 hit (3 stall cycles).
* Both prefetchers stop at a 4 KiB boundary; straight-line code crossing it takes a
  demand miss.
* Parity detects single-bit errors per word or tag; two errors in one word, or in a word
  and its parity bit in the meta word, are not detected.

What a unit bench can rely on
-----------------------------

* ``fetch_req_i`` needs no handshake: the PC may change in any cycle (a branch); lines
  already requested for an abandoned PC still arrive and are kept. ``flush_i`` must stay
  high until ``flush_done_o`` and fall afterwards before the next flush.
* Every accepted L0 request gets exactly one response, on its own port, with its line
  address, either the memory contents at that time or ``err``.
* The data returned equals the memory contents as of the last flush that completed before
  the request, or later contents (the cache does not snoop writes).
* AXI reads are always 4-beat INCR, 8 bytes per beat, line aligned, and in the same
  4 KiB page as a line some L0 requested.
* After ``flush_done_o`` every fetch misses until refilled.
* Fault injection: ``inject_flip`` on ``gen_way[w].u_data_sram`` or
  ``gen_way[w].u_meta_sram`` of the L1 (one bit in one way and set until that line is
  refilled: a data bit and its parity bit in the meta word cancel) is detected and
  repaired by a refill; the core still receives the correct instruction.
* Measured by the fetch unit bench (``dv/unit/fetch`` and ``dv/unit/fetch_sensor_node``,
  seeds 1, 4 and 2, AXI memory with an AR handshake to first beat of ``d`` = 6 cycles,
  beats back to back), the same at both configurations: L0 miss with L1 hit 3 stall
  cycles, L0 miss with L1 miss 14 stall cycles (``8 + d``), the next line after a miss 0
  stall cycles, L1 hit latency 2 and L1 miss latency 13 cycles (``7 + d``), a six-line
  loop one L0 miss of 3 stall cycles per iteration. Before the forward of the response
  and the write-cycle response the same runs gave 4, 16, 0, 2, 14 and 4 cycles. The
  designer's earlier smoke figures for 512 straight-line instructions (574 cycles cold,
  516 from the L1, edge_main) are from before the change and were not measured again.
* Measured at the top level (``wake_latency``, a clock-gated WFI woken by ``MSIP``):
  edge_main seed 55 and sensor_node seed 56 alike, the first wake's handler, whose fetch
  misses the L0 and the L1, retires 24 cycles after the interrupt reaches the core complex
  (26 before the forwards), 6 with the handler in the L0; the interrupt is taken after 3
  cycles.
