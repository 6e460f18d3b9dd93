Tightly coupled data memory
===========================

The TCDM unit (``rtl/tcdm``) is the shared, word-interleaved, ECC-protected data memory of
the cluster: a crossbar from every TCDM port to ``Cfg.TcdmBanks`` banks of 512 x 72 bits.
It implements the TCDM port protocol of the interfaces chapter without change; this chapter
fixes the timing, the arbitration, the bank pipeline, the atomic operations, the error code
and the reliability functions (memory initialization, ECC event report, background
scrubber, error injection, MBIST port) precisely enough to write a reference model from it.
The registers that control and observe them are in the control block (registers chapter).

========================  ==========================================================
module                    function
========================  ==========================================================
``nj_tcdm``               top: crossbar, banks, reservation-clear broadcast, master classes
``nj_tcdm_ctrl``          memory initialization, MBIST port, scrub step timer, sweep
                          tracking, error-injection state, status
``nj_tcdm_ecc_report``    per-cycle ECC record of all banks (counts, lowest failing bank)
``nj_tcdm_xbar``          per-bank arbitration, request mux, response mux, range check
``nj_tcdm_arbiter``       round-robin arbiter of one bank with an aging priority class
``nj_tcdm_xbar_req_mux``  one-hot request mux of one bank
``nj_tcdm_xbar_rsp_mux``  one-hot response mux of one port (with its out-of-range answer)
``nj_tcdm_bank``          bank adapter: SRAM, SECDED, read-modify-write, AMO, LR/SC,
                          scrub access, injection, initialization and MBIST muxes
``nj_tcdm_bank_scrub``    scrub sequencer of one bank: sweep pointer, repair entry, claim
``nj_tcdm_amo_alu``       merge of a partial write and the RV32A operations
``nj_ecc_secded_enc``     (72,64) Hsiao encoder (``rtl/common``)
``nj_ecc_secded_dec``     (72,64) Hsiao decoder and corrector (``rtl/common``)
========================  ==========================================================

Configurations
--------------

===================================  ==============  ===============
quantity                             edge_main       sensor_node
===================================  ==============  ===============
ports ``P`` (``tcdm_ports(Cfg)``)    41              9
banks ``B`` (``Cfg.TcdmBanks``)      32              8
words per bank                       512             512
implemented words ``W``              16384           4096
implemented bytes                    131072          32768
===================================  ==============  ===============

Ports of ``nj_tcdm``
--------------------

=======================  ====  ===========================================================
port                     dir   meaning
=======================  ====  ===========================================================
``clk_i``                in    cluster clock
``rst_ni``               in    active-low asynchronous reset of everything but the memory
                               initialization (the cluster reset, including the debug
                               module's ``ndmreset``)
``init_rst_ni``          in    active-low asynchronous reset of the memory initialization
                               (the power-on reset only)
``port_req_valid_i``     in    ``[P]`` request valid
``port_req_i``           in    ``[P]`` ``nj_tcdm_req_t``
``port_src_i``           in    ``[P]`` ``nj_tcdm_src_e``: master class of the port's
                               request, stable with it (see *ECC event report*)
``port_gnt_o``           out   ``[P]`` grant, same cycle, combinational from the requests
``port_rsp_o``           out   ``[P]`` ``nj_tcdm_rsp_t``, ``valid`` two cycles after ``gnt``
``cfg_i``                in    ``nj_tcdm_cfg_t``: scrubber and injection registers of the
                               control block
``status_o``             out   ``nj_tcdm_status_t``: ``init_done``, ``mbist_active``,
                               ``inj_armed``, ``sweep_done`` (pulse), ``repairs`` (count)
``ecc_o``                out   ``nj_tcdm_ecc_evt_t``: the ECC events of one cycle
``mbist_en_i``           in    MBIST enable (``nj_cluster_body`` ANDs it with test mode)
``mbist_req_i``          in    MBIST access in this cycle
``mbist_we_i``           in    1: write ``mbist_wdata_i``; 0: read
``mbist_bank_i``         in    ``[8]`` bank index
``mbist_row_i``          in    ``[9]`` row
``mbist_wdata_i``        in    ``[72]`` raw code word (``[63:0]`` data, ``[71:64]`` check)
``mbist_rdata_o``        out   ``[72]`` raw code word read
``mbist_rvalid_o``       out   ``mbist_rdata_o`` valid (one cycle)
=======================  ====  ===========================================================

``status_o`` and ``ecc_o`` leave registers. The master classes of the integration: the data
port of each core complex ``TcdmSrcCore``, its stream ports ``TcdmSrcStream``, the DMA lanes
``TcdmSrcDma``, and the AXI-to-TCDM adapter its own output ``tcdm_src_o`` (``TcdmSrcHost``,
``TcdmSrcFetch`` or ``TcdmSrcCore`` by the interconnect's manager index in AXI ID bits
``[7:5]``: host, L1 refill or the cores' external path).

Port protocol
-------------

Word address ``a = req.addr`` (16 bits, byte offset ``[18:3]`` of the cluster window).
Bank ``b = a[log2(B)-1:0]``, row ``r = a[log2(B)+8:log2(B)]``.

* ``port_req_valid_i[p]`` with a stable ``port_req_i[p]`` until ``port_gnt_o[p]``.
  ``port_gnt_o[p]`` is high only in a cycle where ``port_req_valid_i[p]`` is high.
* Nothing is granted, in range or not, before the memory initialization has finished and
  while the MBIST port is enabled (``hold``, below): requests wait, they are not refused.
* Out of range: ``a >= W``. Such a request is granted in its first cycle, touches no bank,
  and its response has ``err = 1``, ``rdata = 0``, and ``sc_fail = 1`` if it is an SC,
  else 0. It takes part in no arbitration and clears no reservation.
* In range: granted when it wins its bank's arbitration (below).
* Response: ``port_rsp_o[p].valid`` is high in exactly the cycle ``g + 2`` for a grant in
  cycle ``g``, for every kind of request, and at no other time. A port granted in
  consecutive cycles gets responses in consecutive cycles, in grant order.
* Response fields by request kind (``amo``; ``we`` is ignored when ``amo != None``):

  ==========================  =========================================  =====  =========
  kind                        ``rdata``                                  err    sc_fail
  ==========================  =========================================  =====  =========
  read (None, ``we = 0``)     corrected word                             U      0
  full write (``be = ff``)    undefined                                  0      0
  partial write (``be!=ff``)  undefined                                  U      0
  LR                          corrected old word (both halves)           U      0
  SC                          corrected old word (both halves)           U      F
  AMO (Swap .. Maxu)          corrected old word (both halves)           U      0
  ==========================  =========================================  =====  =========

  ``U``: 1 when the read of the word found an uncorrectable error (then ``rdata`` is the
  stored data bits, uncorrected). ``F``: 1 when the SC did not write (no reservation, or
  ``U``). A write never reads the old word when ``be = 8'hff`` and so never reports ``U``.
* ``be`` of LR, SC and AMOs is ``8'h0f`` (low half) or ``8'hf0`` (high half); the bank uses
  ``be[4]`` to select the high half. Other values are not allowed for these kinds.

Arbitration
-----------

Each bank has one ``nj_tcdm_arbiter`` over all ``P`` ports. A port's request enters the
arbitration of bank ``b`` when it is valid, in range, addresses bank ``b``, and bank ``b``
is not held (below). Exactly one request is granted per bank in every cycle in which at
least one is eligible; out-of-range requests are granted besides, without limit.

* Aging: each port has an age counter, 0 in the first cycle of a request, incremented in
  every cycle the request waits (valid and not granted), saturating at the threshold
  ``AgeThreshold`` (parameter, default 8), and cleared on a grant or while the port is not
  requesting. A request whose counter equals the threshold is *old*.
* If any eligible request of the bank is old, only the old ones compete; otherwise all
  eligible ones do.
* Round robin among the competitors: the bank keeps a priority mask of the ports numbered
  above its last winner (reset: port 0 has highest priority). The winner is the
  lowest-numbered competitor above the last winner, or, if there is none, the
  lowest-numbered competitor. The mask is updated only when the bank grants.

Starvation bound: a request waits at most ``AgeThreshold + 2 + 3 * (P - 1)`` cycles from
its first cycle to its grant (130 cycles at edge_main, 34 at sensor_node), not counting
cycles under ``hold`` and plus three cycles for each scrub access that its bank performs in
the meantime (a claimed cycle and a repair's hold, below). Once it is old
every grant of its bank goes to an old request; round robin among old requests serves each
other port at most once before it, each grant costs the bank at most three cycles (one plus
a hold of two), and a hold in progress when it became old costs at most two. Round robin
alone would give ``2 + 3 * (P - 1)``; aging adds at most ``AgeThreshold`` to that and in
exchange lets a request that has waited ``AgeThreshold`` cycles take precedence over requests
that have just arrived. The crossbar checker asserts the bound.

Bank pipeline
-------------

For a grant in cycle ``g`` (stage names are the RTL suffixes):

=========  =======  ========================================================================
cycle      stage    action
=========  =======  ========================================================================
``g``      ``s0``   arbitration, grant, request mux; the bank input register loads
``g+1``    ``s1``   SRAM access from the input register: a full write encodes and writes;
                    every other kind reads. Reservation check and update. Bank held if the
                    request merges.
``g+2``    ``s2``   SRAM read data (the macro's output register) through SECDED correction
                    and the response mux to the master's input register. A merging request
                    loads the corrected word into the merge register. ECC event registered.
``g+3``    ``s3``   merging requests only: merge or AMO result, encode, SRAM write.
=========  =======  ========================================================================

The two combinational paths that cross to the masters are the grant (``s0``) and the
response mux (``s2``), the two exceptions of the interfaces chapter.

Bank hold. A request *merges* when it is a partial write (``we = 1``, ``amo = None``,
``be != 8'hff``, including ``be = 0``), an SC or an AMO. The bank raises its busy output in
``g+1`` and ``g+2``; requests to it are not eligible in those cycles and wait at the
arbiter (their age grows). The next grant to the bank is in ``g+3`` at the earliest, so
the SRAM write of ``s3`` never meets another access, and a request behind a merge sees its
result. Reads, LR and full writes do not hold: one of them per bank per cycle. A read in
the cycle after a full write to the same word returns the new data.

Merge in ``s3`` (``nj_tcdm_amo_alu``), with the old word ``o`` (corrected) and the request's
``wdata`` ``w``:

* partial write: byte ``k`` is ``w`` where ``be[k]``, else ``o``.
* SC: the selected half is ``w``'s selected half; the other half is ``o``'s.
* AMO on the selected 32-bit halves ``x`` (of ``o``) and ``y`` (of ``w``): Swap ``y``;
  Add ``x + y`` (mod 2^32); Xor, And, Or bitwise; Min, Max signed; Minu, Maxu unsigned.
  The result replaces the selected half; the other half keeps ``o``.

The write of ``s3`` is skipped when the read found an uncorrectable word (``U``) and when
an SC failed. A merge of a word with a corrected single-bit error writes the corrected
merged word back (the error is still reported).

LR/SC reservations
------------------

Each bank holds one reservation per hart: a valid bit and a row. All are invalid after
reset. Reservations are word (64-bit) granular; a reservation on either half covers the
word. Updates take effect at the end of ``s1``, in this order of priority:

1. An LR of hart ``h`` in ``s1`` of bank ``b`` sets hart ``h``'s reservation in bank ``b``
   to its row.
2. Every LR and SC in ``s1`` of any bank broadcasts a clear for its hart (``nj_tcdm`` ORs
   the banks' clear vectors and feeds the result to every bank in the same cycle). It
   clears that hart's reservation in every bank except where rule 1 sets it.
3. A request in ``s1`` that writes or may write a word (full write, partial write, AMO,
   and an SC whose reservation matches) clears every hart's reservation on that row of that
   bank, even if the write is later skipped for an uncorrectable word.

An LR sets its reservation even when its read is uncorrectable (the response carries
``err``). An SC of hart ``h`` succeeds when, at ``s1``, hart ``h``'s reservation in the bank
is valid for the SC's row, and the read finds no uncorrectable error. Requests from masters other
than harts carry ``hart = 0`` and never issue LR or SC; their writes clear reservations
like any other. Because the bank is held during a merge, no LR can land on a row between
the reservation clear of a merge (``s1``) and its write (``s3``).

SECDED code
-----------

A (72,64) Hsiao code: ``code[63:0]`` is the data, ``code[71:64]`` the check bits. The
parity-check matrix ``H`` has 72 distinct odd-weight columns of 8 bits:

* check bit ``j`` (code bit ``64 + j``): the unit column ``1 << j``;
* data bits 0 to 55: the 56 weight-3 columns in increasing numeric order
  (``8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13, 8'h15, 8'h16, 8'h19, ...``, last ``8'he0``);
* data bits 56 to 63: the weight-5 column ``8'h1f`` rotated left by 0 to 7
  (``8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f``).

This is the minimal-weight choice (all weight-3 columns first, then the fewest weight-5
ones), and every row of ``H`` has 27 ones, so each check bit is an XOR of 26 data bits.
The constant table ``DataColumns`` in both modules is this list.

* Encoder: ``code[64 + j] = XOR of data[i] over all i with DataColumns[i][j] = 1``.
* Decoder: ``syndrome = recomputed check bits XOR code[71:64]``.

  * syndrome 0: no error, ``single_err = double_err = 0``;
  * syndrome equal to a column of ``H``: that bit is flipped (a check-bit error leaves the
    data unchanged), ``single_err = 1``;
  * any other syndrome (even weight: two errors; odd weight not in ``H``: three or more):
    ``double_err = 1``, data returned uncorrected.

Error reporting
---------------

Every SRAM read of ``s1`` is checked in ``s2``: master reads, partial writes, LR, SC and
AMOs, and the scrubber's sweep reads; not full writes, and not the reread of a repair
(its error was reported by the read that queued it). An uncorrectable word gives ``err``
in the response (cycle ``g + 2``). Each bank registers its event in ``g + 3`` (corrected or
uncorrectable, row, syndrome, master class); ``nj_tcdm_ecc_report`` merges the banks into
``ecc_o`` in ``g + 4``:

====================  =====================================================================
field                 meaning
====================  =====================================================================
``corr_count``        banks that corrected a single-bit error (0 to ``B``)
``uncorr_count``      banks that found an uncorrectable word (0 to ``B``)
``uncorr_valid``      ``uncorr_count != 0``; the three fields below describe the
                      uncorrectable error of the lowest-numbered such bank
``uncorr_addr``       word address ``row * B + bank`` (byte offset ``[18:3]``)
``uncorr_syndrome``   SECDED syndrome of that read
``uncorr_src``        master class of that read
====================  =====================================================================

Master classes (``nj_tcdm_src_e``): 0 core (a core's loads, stores and AMOs, the FP
load/store unit, and core external accesses through the host port), 1 stream, 2 DMA, 3 host,
4 instruction fetch (L1 refill from TCDM), 5 scrubber. A port's class is ``port_src_i``,
sampled with the grant; a port whose master does not set it is driven 0 (core). The
control block keeps the counts and the log (registers chapter).

Memory initialization
---------------------

The words of an SRAM start with arbitrary contents. After the power-on reset (``init_rst_ni``)
every bank writes the code word zero (64 zero data bits, 8 zero check bits, which is valid:
every check bit is an XOR of data bits) to every row, all banks in parallel, one row per
cycle. With cycle 0 the first cycle in which ``init_rst_ni`` is high, rows 0 to 511 are
written in cycles 0 to 511 and ``status_o.init_done`` is high from cycle 512, the first cycle
in which the crossbar can grant: **512 cycles** at both configurations (``TCDM_STATUS.init_done``
readable one cycle later). Until then the crossbar grants nothing: masters keep their
requests and wait. A host access to the TCDM waits in the AXI-to-TCDM adapter (its AXI
transaction completes late, never with an error); a hart woken meanwhile waits for its
first instruction fetch and data accesses.

After the initialization every word reads zero without error, so partial writes, AMOs and
reads of words never written before behave as on any other word; software need not write
whole words first.

A reset of ``rst_ni`` alone (the cluster reset: ``ndmreset`` of the debug module) does not
rerun the initialization and does not touch the contents. It clears the bank pipelines: the
``s3`` write of a merge cut by the reset is lost (the word keeps its old value), the repair
entries and the sweep pointers return to empty and row 0, and an armed injection is disarmed.

The initialization pauses while the MBIST port is enabled and continues afterwards.

Background scrubber and repairs
-------------------------------

Each bank has a scrub sequencer (``nj_tcdm_bank_scrub``) with two kinds of work:

* Repair of a queued row. A checked read that corrects a single-bit error and whose access
  does not write the word back itself (a read, an LR, a failed SC, a sweep read) queues its
  row. A bank has one entry; a row that arrives while the entry is full is dropped (the
  next sweep finds it). Partial writes, successful SCs and AMOs write the corrected, merged
  word back themselves.
* Sweep read of the bank's next row, when a scrub step is pending.

A repair goes first. Work is *issued* in a cycle in which the crossbar grants nothing to the
bank, no merge holds the bank and nothing holds the TCDM (initialization, MBIST): it enters
the bank's input register like a request. A sweep read is a plain read (one SRAM cycle, no
hold, no response). A repair is a merge with no byte enabled: it rereads the row, corrects
it and, in ``s3``, writes the corrected word back, holding the bank in ``s1`` and ``s2``
exactly like a partial write. Because of that hold no master access to the bank falls
between the reread and the write, so a scrub write never races a master's write: when a
master wrote the row after the queuing read, the reread finds no error and the repair
writes nothing. A repair that finds an uncorrectable word writes nothing either. A repair
write keeps the LR/SC reservations of the row. ``status_o.repairs`` counts the repair
writes of the cycle (the control block's ``SCRUB_REPAIRS``).

Sweep. While ``SCRUB_CTRL.enable`` is set, a step timer gives a scrub step to every bank
every ``max(SCRUB_INTERVAL, 1)`` cycles (it does not run while the TCDM is held and restarts
when the scrubber is enabled). A step makes one sweep read pending in each bank, for the
row the bank's sweep pointer names; the pointer then moves to the next row and wraps from
511 to 0. A step that arrives while the bank's previous one is still pending is dropped.
When every bank has wrapped its pointer since the last sweep, ``status_o.sweep_done`` pulses
(the control block's ``SCRUB_SWEEPS``). Sweep errors are reported with class 5, and a
corrected sweep read queues its row for repair. A full sweep of the TCDM therefore takes
``512 * SCRUB_INTERVAL`` cycles: **131,072 cycles** (262 us at 500 MHz) at the reset value
256, at both configurations. Disabling the scrubber drops a pending step and keeps the
pointers; repairs run whether or not the scrubber is enabled.

Progress under load. Work that has found no idle bank cycle for ``max(SCRUB_WAIT, 1)``
cycles raises the bank's claim, a register ORed into its hold output: in the next cycle the
crossbar grants nothing to that bank and the work issues. Pending work thus issues at most
``max(SCRUB_WAIT, 1) + 2`` cycles after it became pending (the 2 for a merge in progress when the
claim rose); each claimed access costs the bank's masters one cycle (a repair three). A
repair goes before a pending sweep read, and the wait restarts after each issue, so a sweep
read waits behind every repair queued ahead of it. With ``SCRUB_INTERVAL > SCRUB_WAIT + 2``
and no repair queued while a step is pending, no step is dropped and a sweep under any load
takes ``512 * SCRUB_INTERVAL`` cycles; the reset values (256, 64) satisfy the condition.
Repairs queued one after another (a corrected read of another row in the issue cycle of
each repair) can delay the sweep read past the next step, which is then dropped: the sweep
then takes longer, by one interval per dropped step (found by the bank's control proof
harness, known issues).

Error injection
---------------

For software self-test the control block's injection registers name a bank
(``INJ_BANK``) and a 72-bit flip mask (``INJ_CHECK``, ``INJ_DATA_HI``, ``INJ_DATA_LO``:
check bits ``[71:64]``, data ``[63:0]``). ``INJ_CTRL.arm`` arms the injection
(``INJ_STATUS.armed``). The next *master write* to that bank, that is the ``s1`` write of a
full write or the ``s3`` write of a partial write, successful SC or AMO, stores its code word
XOR the mask, and the injection disarms in the same cycle (``INJ_STATUS.armed`` reads 0
afterwards). Repair writes, the initialization and MBIST writes never take it. The mask is
read at the write, not at the arm. One mask bit makes a single-bit error (the next read
corrects it, counts it and queues a repair), two bits an uncorrectable word (error
response, log, interrupt); the next full write of the word heals it. ``INJ_CTRL.disarm``
disarms without injecting; a bank index at or beyond ``B`` never matches. The injection acts on
the first master write after the arm takes effect, whichever master it comes from: a hart
that arms and then stores orders the two by reading ``INJ_STATUS`` until ``armed`` reads 1
and branching on the value before the store (a store does not wait for an earlier
peripheral write), and keeps other masters away from the bank meanwhile.

A typical self-test: write the masks and the bank of a scratch word, arm, wait for
``INJ_STATUS.armed``, store the word (a 64-bit FP store writes it whole, a 32-bit store
merges), read it back and check the data and ``ECC_CORR_COUNT``, then repeat with two mask
bits and check the error response (a core load logs it in ``nj_memerr`` and raises the
bus-error interrupt), ``ECC_STATUS`` and ``ECC_FIRST_*``, and ``IRQ_STATUS.err``; finally
rewrite the word whole.

MBIST port
----------

``mbist_en_i`` (effective only when ``test_mode_i`` is high, the AND is in
``nj_cluster_body``) gives every bank's SRAM to the MBIST port, bypassing the code: 72 raw
bits in both directions. ``nj_tcdm_ctrl`` registers the enable and the port. While the
registered enable is high the crossbar grants nothing, the scrubber issues nothing and the
initialization pauses (``TCDM_STATUS.mbist_active``).

Timing, for an access presented on the port in cycle ``A`` (``mbist_req_i`` high with
``mbist_we_i``, ``mbist_bank_i``, ``mbist_row_i`` and ``mbist_wdata_i``): the SRAM of the
selected bank is accessed in ``A + 1``; a read's data is on ``mbist_rdata_o`` with
``mbist_rvalid_o`` in cycle ``A + 3`` (read latency 3 cycles). One access per cycle, reads
and writes in any mix, answers in order; a read in the cycle after a write to the same row
returns the new word. A bank index at or beyond ``B`` writes nothing and reads zero. The
first access may be presented in the cycle after ``mbist_en_i`` rises (it is registered
with the access). Enable MBIST only when no TCDM traffic is in flight (after reset, or once
every master is idle); an access in flight when the enable rises has an undefined result.
After MBIST the memory holds what MBIST wrote; a word written with inconsistent check bits
is corrected or reported by the normal path like any other error.

Internal interfaces
-------------------

``nj_tcdm_xbar #(NumPorts, NumBanks, NumWords, AgeThreshold = 8)``: the master ports of
``nj_tcdm`` plus, per bank, ``bank_req_valid_o`` and ``bank_req_o`` (``nj_tcdm_req_t``, the
granted port's request unchanged, combinational in ``s0``), ``bank_busy_i`` (hold) and
``bank_rsp_i`` (``nj_tcdm_rsp_t`` in ``s2``; its ``valid`` must equal the crossbar's own
``s2`` valid, which alone drives ``port_rsp_o.valid``), ``bank_port_o`` (the granted port
index, for the master-class mux of ``nj_tcdm``) and ``hold_i`` (grant nothing; a register
of ``nj_tcdm_ctrl``). The crossbar keeps, per bank, the granted port index for ``s1`` and
``s2`` and, per port, the out-of-range response.

``nj_tcdm_bank #(NumBanks, Words, NumHarts)``: ``req_valid_i``/``req_i`` (accepted
unconditionally; the crossbar never drives ``req_valid_i`` while ``busy_o``), ``busy_o``
(registered), ``rsp_o`` (``s2``; ``valid`` two cycles after ``req_valid_i``),
``res_clear_o[NumHarts]`` (one-hot hart of an LR or SC in ``s1``, else 0),
``res_clear_i[NumHarts]`` (the OR of all banks' ``res_clear_o``, same cycle), the
initialization and MBIST inputs (registers of ``nj_tcdm_ctrl``; the raw SRAM output goes
back as ``mbist_rdata_o``), the scrub inputs (enable, step pulse, wait bound) and outputs
(``sweep_wrap_o`` when the last row's sweep read issues, ``repair_o`` in the cycle of a
repair write), the injection select and mask with ``inj_used_o`` (the cycle of the injected
write), and the five registered ECC event outputs (corrected, uncorrectable, row, syndrome,
class; the last three are datapath registers, valid with a pulse). The bank uses address
bits ``[log2(NumBanks) +: log2(Words)]`` as the row and ignores the rest.

``nj_tcdm_bank_scrub #(Words)``: ``enable_i``, ``step_i``, ``wait_i``, ``hold_i``, the repair
push from ``s2`` (``repair_push_i``, ``repair_row_i``), ``idle_i`` (no grant and no merge
hold in this cycle) and the issue outputs (``issue_o``, ``issue_repair_o``, ``issue_row_o``),
``claim_o`` (registered) and ``sweep_wrap_o``.

``nj_tcdm_arbiter #(NumReq)``: ``req_i``, ``old_next_i`` (the crossbar's next-state old
flags), one-hot ``gnt_o``, ``gnt_idx_o``, ``gnt_valid_o = |req_i``. Its state is the
priority mask and a registered copy of the old flags, loaded every cycle, so each bank's
arbiter reads its own copy and no flag drives the arbiters of all banks. The winner (the
lowest-numbered request of the highest class, the class being the pair old flag, priority
mask bit, old first) is found in one of two forms, chosen by ``NumReq``. Up to 16 requests
(sensor_node's 9): an order matrix, ``ahead[p][q]`` when request ``q`` takes precedence over
request ``p`` (a higher class, or the same class and a lower index), decoded from the
registers alone while the requests are still being decoded; a request is granted when no
request ahead of it is present, one AND-OR level after the requests. Above 16 (edge_main's
41), where the matrix's ``NumReq * (NumReq - 1)`` entries outgrow it: four prefix searches
(lowest old request above the last winner, lowest old request, lowest request above the
last winner, lowest request) and the choice among them. Both forms give the same grant in
every state (Yosys ``equiv_induct`` of the two at 2, 9 and 16 requests).

Timing
------

``syn/tcdm`` synthesizes ``nj_tcdm_syn_top``: the edge_main crossbar (41 ports, 32 banks,
all arbiters, request and response muxes) with bank 0 built and the other banks' request,
hold and response signals as ports, constrained as register boundaries (requests in at
100 ps, the other banks' responses in at 900 ps, grant out with 500 ps left to the master,
everything else out with 100 ps). The OpenROAD flow's synthesis (slang front end,
``-noabc``, hierarchical, ASAP7 slow corner) and OpenSTA at 2.0 ns gave:

============================================================  ===========  =========
path                                                          arrival      slack
============================================================  ===========  =========
request inputs, arbiter, grant to ``port_gnt_o`` (worst)      1026 ps      +474 ps
SRAM output, correction, response mux to ``port_rsp_o``       1141 ps      +759 ps
merge register, AMO ALU, encoder, SRAM write data             1090 ps      +860 ps
register endpoints (worst, ``merge_s1_q``)                                 +766 ps
============================================================  ===========  =========

191,334 cells, 24,818 um2 (one bank's macros included); no negative slack. A first run,
with a single set of old flags shared by all 32 arbiters, failed by 260 ps: one inverter
drove the 226-load flag net unbuffered into every bank's arbiter. Giving each arbiter its
own registered copy of the flags closed it. The flow's floorplan step on the second
netlist reports no setup violation (+474 ps). Each synthesis took about 17 minutes
(hierarchical; a flat run did not finish technology mapping within 25 minutes).

These figures predate the reliability functions. With them, one bank was synthesized on its
own (``syn/tcdm/config_bank.mk``: ``nj_tcdm_bank`` with its scrub sequencer, ASAP7 slow
corner, flat, ``-noabc``) and timed with OpenSTA at 2.0 ns, with the crossbar's share of the
cycle as port delays (``syn/tcdm/constraint_bank.sdc``: the granted request in at 1100 ps,
the response out with 500 ps left for the response mux, the hold out with 1000 ps left):

============================================================  ===========  =========
path                                                          arrival      slack
============================================================  ===========  =========
granted request, scrub issue, ``sweep_wrap_o``                1482 ps      +418 ps
SRAM output, correction, ``sc_fail``/``rdata`` to ``rsp_o``   1073 ps      +427 ps
granted request, scrub issue, sweep pointer increment         1520 ps      +446 ps
============================================================  ===========  =========

2,034 um2 (the three macros included), no negative slack. The crossbar additions (hold
gating of the request matrix, master-class mux after the arbiter) were not synthesized
again; the hold is one AND with a register per request bit.

The sensor_node crossbar is a layout partition (``syn/pnr/nj_tcdm_xbar``: 9 ports, 8 banks,
the TCDM budgets of the integration guide). Its longest path is a request's address (in at
500 ps) through the range check and bank decode, the arbiter and the request mux to
``bank_req_o`` (due at 1400 ps). In the insertion-delay screen (``make pnr-screen``, 250 ps)
with the arbiter's prefix form it had +208.3 ps: about 240 ps of decode and its fanout,
225 ps from the eligible requests to the grant (the four candidates and the choice among
them) and 228 ps of select fanout and mux; the third layout missed it by 4.6 ps. With the
order matrix the grant comes 160 ps after the eligible requests: +299.3 ps on that path,
+523.0 ps at ``port_gnt_o`` (was +423.8), the worst endpoint unchanged (``port_rsp_o``,
+180.4 ps, the response mux from the banks' s2 outputs); 10,868 cells and 1,343 um2 (was
10,582 and 1,301).

Verification hooks
------------------

Checkers in ``dv/assert/tcdm`` (bound to ``nj_tcdm_xbar`` and ``nj_tcdm_bank``): request
stable until grant; grant only with a request; at most one grant per bank per cycle and
one-hot arbiter grants; no grant to a held bank; a response exactly two cycles after each
grant and no response without one; one-hot response selects; the bank's SRAM never gets a
request in ``s1`` and a write in ``s3`` together; nothing is granted under ``hold`` (the wait
bound does not count those cycles); scrub work issues only in an ungranted, unheld cycle and
never during initialization or MBIST, and within two cycles of its claim; a repair write is
an ``s3`` write; an injection is taken only while enabled and by a master write, by at most
one bank, and only while armed; the MBIST bank select is one-hot and every MBIST read
answers two cycles after its SRAM access (``nj_tcdm_ctrl_checker``). A bench injects errors
with the SRAM model's ``inject_flip`` through the hierarchy
``u_tcdm.gen_bank[b].u_bank.u_sram.inject_flip(row, mask)``; a scrub repair rewrites such a
word, so a model of the errors clears its mask at the repair write (``repair_o`` of the
bank, row in the bank's input register ``row_s1_q``).

What was run
------------

Verilator ``-Wall`` and slang lint of the cluster at edge_main and sensor_node and Yosys
elaboration (``make lint elab``). Unit benches with the checkers bound:

* ``dv/unit/tcdm`` (edge_main, seeds 1 and 2) and ``dv/unit/tcdm_sensor_node`` (seed 3):
  the grant-order reference model of the port protocol, with the initialization waited for
  and checked (reads of zero, partial writes and AMOs on words never written, no rerun on
  ``rst_ni``), repairs of rows queued by corrected reads followed in the model. Measured:
  initialization 512 cycles at both configurations; worst wait 11 and 15 cycles at
  edge_main, 7 at sensor_node.
* ``dv/unit/tcdm_rel`` and ``dv/unit/tcdm_rel_sensor_node`` (the designer's bench of the
  reliability functions, one seed each): initialization time and contents, repair after a
  corrected read and after a failed SC, and its race with a master write, one full sweep
  repairing one injected single-bit error per bank and reporting an uncorrectable word with
  the scrubber's class, sweep time, a sweep under saturating load from every port, error
  injection (single, double through a merge, disarm, other bank; nothing armed after reset;
  with ``+inj_idle``, test ``tcdm_rel_inj_idle``: a mask and bank configured through reset
  without an arm leave the writes to that bank unchanged), MBIST raw write and read
  and a word with a wrong check bit read through the normal path. Measured, identical at
  both configurations: initialization 512 cycles; sweep of the whole TCDM at the default
  interval 131,072 cycles between two sweeps (131,074 from the enable); under load from
  every port with interval 32 and wait 8 a sweep in 16,384 cycles, unchanged; MBIST read
  latency 3 cycles.

* ``dv/unit/tcdm_rules_sensor_node`` (written from this chapter and the registers chapter by
  another member than the designer; ``nj_tcdm`` with the control block's ECC log): a bench
  model with its own SECDED code from the chapter's column definition checks every response
  at grant + 2, every ECC event at grant + 4 and the log registers in every cycle; one test
  per rule group (initialization, correction of all 72 bit positions, uncorrectable
  detection for every request kind, the log's first, last, multiple and overflow rules with
  two banks in one cycle, sweep and repair, the repair and sweep bound under continuous
  load, the full repair queue, every injection mode, MBIST, AMOs on a corrected word) and
  three random runs with reset under traffic, 14 runs, 0.2 to 1.3 s each. Measured: sweep
  at interval 0 in 512 cycles; under full load (interval 16, wait 4) 8,192; a pending repair
  issues 4 cycles after it is queued with ``SCRUB_WAIT`` 4 (bound 6).

Not run: the rules bench at edge_main (its files build with ``NJ_CFG_SEL=0``; not in the
regression). The top-level error-path tests are in the verification chapter.

Not in this unit
----------------

The ECC counts and log registers, the scrubber's and the injection's registers are in the
control block (registers chapter).
