Power controller and Q-channel
==============================

``nj_power`` (``rtl/power``) is the cluster's power controller. It implements the device side
of the AMBA Q-channel (AMBA Low Power Interface Specification, Q-Channel interface): on a
quiesce request it stops new work from entering the cluster, waits for the work in flight to
drain, and then accepts (the SoC may stop the cluster clock) or denies. It also counts
``mtime`` in the SoC clock domain, so that ``mtime`` and the timer compare run while the
cluster clock is stopped ("mtime" below). The per-core clock
gates of the core complex are not part of this unit: their enables stay in
``nj_core_complex`` (core complex chapter, "Clock gates"), computed from levels in the
ungated clock domain; this unit only reads the harts' status.

Files (``rtl/power/power.f``): ``nj_power`` (top: synchronizer, channel state machine, quiet
condition), ``nj_power_axi_mon`` (outstanding-transaction monitor of one AXI port),
``nj_power_host_gate`` (holds new AW and AR of the host slave at the cluster side of its CDC
bridge, and W beats until their AW has passed), ``nj_power_qactive`` (QACTIVE, in the SoC
clock domain), ``nj_power_mtime`` (``mtime`` and the timer term of QACTIVE). Bound
checkers: ``dv/assert/power``.

Ports
-----

=============================  =====  ==========  =============================================
port                           dir    clock       function
=============================  =====  ==========  =============================================
``qreqn_i``                    in     async       QREQn from the SoC's Q-channel controller
``qacceptn_o``                 out    clk_i       QACCEPTn, from a register (reset 0)
``qdeny_o``                    out    clk_i       QDENY, from a register (reset 0)
``qactive_o``                  out    soc_clk_i   QACTIVE, from a register (reset 0)
``hart_status_i[N]``           in     clk_i       parked, sleeping, fp_busy per hart
                                                  (parked and sleeping include the
                                                  L1's idle state, below)
``dma_idle_i``                 in     clk_i       DMA queue empty, nothing outstanding
``sys_rst_held_i``             in     clk_i       the system reset after ``ndmreset`` is
                                                  requested or held (a reset-tree
                                                  register; not quiet)
``axi_req_i``/``axi_rsp_i``    in     clk_i       cluster-side AXI ports watched for
                                                  outstanding transactions (below)
``host_closed_i``              in     clk_i       host gate holds AW and AR (registered)
``host_waiting_i``             in     clk_i       a host AW or AR waits at the closed gate,
                                                  or below the closing gate (below)
``soc_host_req_i``/``_rsp_i``  in     soc_clk_i   the host slave's SoC face, ``s_axi``
``irq_ext_i[N]``               in     async       external interrupts (QACTIVE only)
``rtc_i``                      in     async       real-time clock (``mtime`` counts its
                                                  rising edges)
``mtimecmp_min_i[63:0]``       in     clk_i       least ``MTIMECMP`` of the present harts
                                                  whose ``mie.MTIE`` is set
``mtimecmp_settling_i``        in     clk_i       ``mtimecmp_min_i`` does not yet show a
                                                  ``MTIMECMP`` write or a change of a
                                                  hart's ``mie.MTIE``
``mtime_o[63:0]``              out    clk_i       ``mtime``, from a register (reset 0)
``soc_dmi_pending_i``          in     soc_clk_i   DMI request pending (QACTIVE only)
``soc_face_hold_i``            in     soc_clk_i   the SoC faces drain after ``ndmreset``
                                                  (a reset-tree register; QACTIVE only)
``dmi_pending_i``              in     clk_i       the debug module has a DMI request waiting
``timeout_i[15:0]``            in     clk_i       drain timeout in cycles (``QCH_TIMEOUT``)
``host_stop_o``                out    clk_i       hold new host AW and AR (register)
``dma_launch_stop_o``          out    clk_i       hold new DMA launches (register)
``evt_deny_o``                 out    clk_i       one-cycle pulse per denial (counter event)
=============================  =====  ==========  =============================================

Resets: ``rst_ni`` and ``soc_rst_ni`` are the power-on resets of the two domains,
``sys_rst_ni`` and ``soc_sys_rst_ni`` the system resets (power-on reset or ``ndmreset``).

``timeout_i`` comes from the control block's ``QCH_TIMEOUT`` register (reset value 256);
``mtimecmp_min_i`` and ``mtimecmp_settling_i`` come from the control block (registers
chapter), and ``mtime_o`` goes to it.
``dmi_pending_i`` and ``soc_dmi_pending_i`` come from the debug module. ``dma_idle_i`` comes
from the DMA engine; until the DMA engine is in the cluster it is 1 (nothing can be
outstanding on the DMA port).

Q-channel states
----------------

The device side follows the six states of the Q-channel. ``qreqn`` below is QREQn after its
two-flop synchronizer (``nj_cdc_sync``, reset value 0); every output is a register loaded
from the next state, so QACCEPTn and QDENY never glitch.

============  =======  ==========  =====  ==================================================
state         qreqn    QACCEPTn    QDENY  controller action
============  =======  ==========  =====  ==================================================
RUN           1        1           0      normal operation; ``qreqn`` = 0 enters REQUEST
REQUEST       0        1           0      host gate and DMA launches stopped; waits for the
                                          quiet condition (accept) or a deny reason
STOPPED       0        0           0      quiesced; ``qreqn`` = 1 enters EXIT
EXIT          1        0           0      host gate and DMA launches reopened; next cycle
                                          QACCEPTn = 1 and RUN
DENIED        0        1           1      host gate and DMA launches reopened; ``qreqn`` =
                                          1 enters CONTINUE
CONTINUE      1        1           0      QDENY has fallen; next cycle RUN
============  =======  ==========  =====  ==================================================

Reset follows the AMBA Low Power Interface Specification (Q-Channel interface, "Device
reset"): a device drives QACCEPTn and QDENY low during reset, and the controller releases it
either with QREQn low, in Q_STOPPED, or with QREQn high, in Q_EXIT, after which the device
raises QACCEPTn and enters Q_RUN. The controller therefore resets into STOPPED: QACCEPTn = 0,
QDENY = 0, ``host_stop_o`` and ``dma_launch_stop_o`` high, and the host gate
(``nj_power_host_gate``) resets closed. The synchronizer's reset value 0 is the QREQn of
STOPPED, so a QREQn held low through reset shows no edge, and a QREQn high at the release
is an ordinary rise in STOPPED:

* QREQn high at the release (Q_EXIT): ``qreqn`` rises two cycles after the release, EXIT
  follows (gate and DMA launches reopened) and QACCEPTn rises 4 cycles after the release,
  counting the first rising edge of ``clk_i`` with the reset released as cycle 1 (as for any
  exit, "Latencies"). At the cluster's ``rst_ni`` pin the reset synchronizer adds two
  cycles: QACCEPTn rises at the sixth rising edge of ``clk_i`` after the pin rises.
* QREQn low at the release (Q_STOPPED): the controller stays in STOPPED until QREQn rises,
  then passes EXIT to RUN with the exit latency (QACCEPTn 4 cycles after QREQn is sampled
  high).

While STOPPED out of reset the cluster behaves as in any STOPPED ("What stops and what
waits"): host AW and AR wait at the closed gate and in the bridge's CDC FIFOs and raise
QACTIVE, DMA launches wait, and nothing is dropped. The harts stay parked (they start on a write
of ``WAKE``, which comes through the host slave), so the host cannot load or start a program
until the SoC raises QREQn; its first access (the driver's ``nj_open`` reads the
identification registers) raises QACTIVE, the usual reason for a controller to leave
Q_STOPPED. The TCDM's memory initialization runs on ``clk_i`` meanwhile. The core complex's
clock-gate enables are forced on during reset and follow the parked harts afterwards (core,
FPU and stream clocks gated, "Clock-gate enables"); the power controller does not change
them. The SoC may stop ``clk_i`` in this STOPPED as in any other once the reset has been
released with the clock running (integration chapter); the memory initialization then waits
for the clock, and a host access waits as above. The channel's state (the synchronizer, the
state machine, the quiet condition and the drain count, QACTIVE) is reset by the cluster's
power-on resets, not by the debug module's ``ndmreset``. What watches a port takes that
port's reset, the system reset of its domain: ``ndmreset`` resets the host gate (closed; it
opens one cycle later in RUN), the drain monitors (``nj_power_axi_mon``), QACTIVE's counts
at ``s_axi`` and ``mtime``. A transaction outstanding at ``ndmreset`` on a watched port of
the cluster domain is dropped with its port (debug chapter), and its count goes with it
(``power_ndmreset``). A host transaction accepted at ``s_axi`` is answered there by the
host slave's SoC-face drain before the SoC system reset is released (AXI chapter,
``nj_axi_sub_face_drain``); QACTIVE's count of it falls with that answer or is reset with
the SoC system reset. Afterwards an idle cluster's QACTIVE is low and a quiesce is accepted
as if the transaction had never been.

The SoC is not reset by ``ndmreset`` and answers what it accepted before the reset: the
reset sequence drains the SoC faces of the narrow master and the DMA (AXI chapter,
``nj_axi_face_drain``), so none of those answers reaches a watched port, and every B and
last R on a watched port decrements its count (the bound checker asserts that none arrives
at 0). ``sys_rst_held_i`` is high from the cycle after ``ndmreset`` rises, before any
count is reset, until the faces have drained: no quiesce is accepted while a transaction
is open at a SoC face. ``soc_face_hold_i`` raises QACTIVE meanwhile.

QACCEPTn = 0 together with QDENY = 1 never occurs. The
controller expects the SoC to follow the protocol: QREQn falls only in RUN and rises only in
STOPPED or DENIED; the bound checker reports a violation by the SoC.

Quiesce conditions
------------------

In REQUEST the controller evaluates, every cycle, the quiet condition (registered):

* every hart is parked, or asleep in WFI, and its FP subsystem is idle (``hart_status_i``:
  ``parked || sleeping``, and ``!fp_busy``);
* the DMA engine is idle (``dma_idle_i``);
* nothing is outstanding on the watched AXI ports: at the cluster side of the host slave's
  bridge (after the gate), the instruction-cache refill manager, the cores' external-access
  manager, and the narrow master at the cluster side of its bridge. A port is idle in a
  cycle in which no AW, W or AR is presented and every accepted AW has had its B and every
  accepted AR its last R in an earlier cycle (``nj_power_axi_mon``: counters of accepted and
  completed transactions, and the port's valids of that cycle);
* the SoC side's copy of the least ``MTIMECMP`` is current (``nj_power_mtime``): neither
  is ``mtimecmp_settling_i`` high nor does ``mtimecmp_min_i`` differ from the value the
  crossing last took. Once the crossing has taken a value the SoC side loads it without the
  cluster clock, so the compare value after every ``MTIMECMP`` write and ``mie.MTIE``
  change before the accept is the one the SoC side compares while the clock is stopped (a
  hart's ``mie`` write reaches the settling flag at least one cycle before its WFI reaches
  the hart status);
* the host gate is closed (``host_closed_i``);
* the reset tree neither requests nor holds the system reset (``sys_rst_held_i`` low).

All terms describe the same cycle: the hart status and ``dma_idle_i`` are that cycle's
levels, and a port's idle flag is combinational from that cycle's valids and the monitor's
count registers; the condition is then registered once. So a transaction that first
appears on a watched port in the cycle in which a hart's status turns quiet keeps the
condition false in that cycle, and the controller accepts only after it has completed: the
port is idle from the cycle after its B or last R, the quiet condition is registered one
cycle later and QACCEPTn falls one cycle after that (3 cycles after the response).

The registered condition is one cycle old when the state machine acts on it: a transaction
that first appears on a watched port in the cycle after the one evaluated is not seen
before the accept. The accept therefore relies on the unit that reports a hart quiet: its
last transaction must have reached its watched port (or the TCDM) by the cycle in which its
status turns quiet, and nothing may start a new one once it is quiet. Apart from the host
(held at the gate) and the DMA (``dma_idle_i``), new transactions on the watched ports come
only from the harts (their loads and stores and their instruction fetch); see "Hart status
and the watched ports" below.

A deny reason is either activity or the timeout:

* activity: a host AW or AR is waiting at the closed gate, or, while the stop is high, is
  presented below the gate and not accepted (``host_waiting_i``), or the debug module has a
  DMI request pending (``dmi_pending_i``). The gate cannot close behind a presented request
  that is not accepted, and the drain count starts only once the gate has closed, so
  without the second term such a request would keep the controller in REQUEST with neither
  an accept nor a timeout; and what stalls it may itself wait for the stop: a host AR to
  another subordinate waits in the interconnect's input slice behind an outstanding
  ``LAUNCH`` read, which ``dma_launch_stop_o`` holds, and once that slice is full the next
  AR stays presented at the gate. ``qchannel_accept_deny`` checks this (a host read whose AR
  the bench's memory accepts only once the stop has dropped): without the term it saw no
  accept and no denial in 400 cycles with ``timeout_i`` = 300;
* timeout: the quiet condition has not been met ``timeout_i`` cycles after the host gate
  closed (the count starts when ``host_closed_i`` is first seen in REQUEST; ``timeout_i`` =
  0 allows exactly one evaluation).

Activity is checked before the quiet condition, so a host that keeps accessing the cluster
is never stopped behind a closed gate. When the quiet condition holds and there is no
activity, the controller accepts. A hart that is running, an FP subsystem with work, a DMA
transfer or an AXI transaction that does not finish within the timeout leads to a denial.

What stops and what waits
-------------------------

From REQUEST until EXIT or DENIED, and from reset until EXIT:

* Host slave: ``host_stop_o`` closes the gate ``nj_power_host_gate`` between the host bridge
  and the narrow interconnect. The gate closes each of AW and AR only in a cycle in which no
  request is presented on it or the presented one is accepted, so an AXI valid is never
  withdrawn; transactions accepted before the gate closed complete normally (their W beats,
  B and R pass). A W beat passes the gate, open or closed, only once its burst's AW has
  been presented downstream (the gate counts AWs presented downstream whose last W beat has
  not passed); a W beat that arrives before its AW, which the bridge's separate AW and W
  FIFOs allow, waits with it. So no W beat of a held AW enters the interconnect, and the
  drain monitors see every W beat that follows the accept's evaluation belong to a counted
  AW. Without this rule a host write whose AW reached the closed gate in the cycle after
  the evaluated one had its W beat presented on the watched port in the first cycle of
  STOPPED (``power_sn_accept_deny_bp``). New AW and AR wait in the bridge's CDC FIFOs; once
  those are full the SoC sees AWREADY/ARREADY low. A host access arriving while STOPPED
  therefore waits (and raises QACTIVE) until the SoC raises QREQn; it then completes
  normally. Nothing is dropped.
* DMA: ``dma_launch_stop_o`` holds new launches (a hart's or the host's read of a launch
  register waits); transfers already queued or running continue, and the DMA is not idle
  until they finish (which, within the timeout, leads to a denial).
* Harts are not stopped: the controller waits for them to be parked or asleep. An interrupt
  can still wake a sleeping hart while the cluster is in REQUEST or STOPPED (the core
  complex's clock-gate enables are levels of the interrupt lines). In REQUEST this makes the
  quiet condition false (a denial at the timeout unless the hart sleeps again); in STOPPED
  it raises QACTIVE, and the SoC is expected to leave STOPPED. The Q-channel is for clock
  gating: no state is lost by stopping the cluster clock, whatever runs.
* A denial or an exit reopens the gate and the DMA launches in the cycle the state changes
  (DENIED or EXIT); waiting host requests then proceed in order.

Hart status and the watched ports
---------------------------------

A hart's ``sleeping`` is the core's sleep level (registered once more in the core complex):
the WFI state with no enabled interrupt pending, an empty scoreboard and idle execution
units and LSU, the level on which the core complex also gates the core clock. The LSU is
idle only once every access has had its response, so a hart reads quiet only after its
last load or store has completed on its port, including a store that waited behind an
earlier access of the same hart (the cores' external-access manager issues one direction
at a time per hart, and the LSU presents a request of another target only once the earlier
ones have answered). ``qch_ext_store_wfi`` (top level) checks this: with the status taken
from the WFI state alone, the controller accepted with the store's AW presented on the
cores' external-access port in the first cycle of STOPPED.

Instruction fetch is part of the status. The L0s and the shared L1 run on the ungated
clock, so two rules keep a sleeping hart from starting a refill after the accept:

* a hart's L0 looks up nothing while the core's sleep register is set (``nj_core_complex``
  gates the fetch request's valid with it), so a sleeping hart's L0 starts no demand
  request and no next-line prefetch; requests it had already started still reach the L1.
  The gate is a register and one AND, so the request stays within the L0's input budget;
  in the cycle an interrupt wakes the core the L0 sees no request and the fetch stage
  waits one cycle, as on a miss;
* the L1 reports ``idle_o``, a register: in the previous cycle no L0 presented a request
  or a flush, and the L1 had no lookup in its pipeline, no next-line prefetch waiting, no
  busy miss entry (so no refill AR waiting or outstanding), no response to send and no
  flush in progress. A refill AR comes only from a miss entry, which comes only from a
  lookup, so once the L1 is idle and every L0 is held, no refill can start.

The cluster's system control (``nj_cluster_sys_ctrl``) gives the power controller each
hart's ``parked`` and ``sleeping`` ANDed with the L1's ``idle_o``; the control block reads
the hart status unchanged. The L1's register describes the cycle before the one evaluated,
like the hart status itself (``sleeping`` is the core's sleep level registered once more),
and an L0 request started in that cycle by a hart whose core clock still ran shows in it. A
prefetch chain behind the WFI (the L0's next-line prefetch and, behind it, the L1's)
therefore keeps the quiet condition false until its last refill has completed and the L1 has
answered. ``qch_fetch_wfi`` (top level) checks this: a WFI placed where the fetch stage's
lookups run into an L0-prefetched line, whose L1 lookup hits an L1-prefetched line: the L1's
prefetch register is loaded as the hart's status turns quiet, and the next refill's AR
follows two cycles later. With the status taken from the core alone, the controller accepted
in the cycle the prefetch lookup was in s1, and the AR was presented in the first cycle of
STOPPED.

QACTIVE
-------

``qactive_o`` is a register in the SoC clock domain (it must work while the cluster clock is
stopped), set while any of these holds:

* a host request is pending at ``s_axi``: AW, W or AR presented, or transactions accepted
  there and not yet answered (``nj_power_qactive`` counts AW and AR handshakes against B
  and last-R handshakes on ``soc_host_req_i``/``soc_host_rsp_i``);
* an external interrupt line is high (``irq_ext_i``, each line through ``nj_cdc_sync`` into
  the SoC domain);
* the debug module has a DMI request pending at its SoC face (``soc_dmi_pending_i``, a
  register of the SoC domain, so it works while the cluster clock is stopped);
* an enabled timer interrupt is due: the SoC domain's ``mtime`` is at or above the least
  ``MTIMECMP`` of the present harts whose ``mie.MTIE`` is set (``nj_power_mtime``, a register
  of the SoC domain, so a timer that expires while the cluster clock is stopped raises
  QACTIVE and the SoC restarts the clock). A hart's WFI wakes only on ``mip & mie``, so a
  hart with ``mie.MTIE`` clear takes no part in the least value (the control block counts
  its ``MTIMECMP`` as all ones; a hart that has not run since reset has ``mie`` zero): a timer that
  software has taken and then disabled, leaving ``MTIMECMP`` in the past, does not hold
  QACTIVE high. Setting ``mie.MTIE`` while ``MTIMECMP`` is in the past makes the term true
  as soon as the new least value has crossed;
* the SoC faces drain after ``ndmreset`` (``soc_face_hold_i``, a SoC-domain register of the
  reset tree; AXI chapter, ``nj_axi_face_drain``);
* the cluster is busy: the quiet condition without the host gate and timer terms is false
  (a register in the cluster domain, reset 0, through ``nj_cdc_sync``). While the cluster
  clock is stopped this level keeps its last value, which was 0 at the accept.

The specification lets a device reset QACTIVE high or low and recommends low unless the
device must do start-up work when it leaves reset. The cluster's start-up work (the banks'
initialization) needs nothing from the SoC's controller, so QACTIVE resets to 0 and so does
the busy level: an idle cluster's QACTIVE stays low through and after reset, whichever of
the two resets is released first (``power_reset_idle``). With the busy level reset to 1 that
test fails: when the SoC reset was released 0 to 7 SoC cycles before the cluster reset,
QACTIVE was high at 1 to 8 SoC clock edges (the synchronizer passed the busy level's reset
value until the cluster reset was released).

Counter widths
--------------

Every counter is as wide as the most transactions it can count, a bound taken from named
parameters of ``nj_pkg`` (the interconnect's ``AxiIcMaxTxn`` = 16 per manager and direction
and ``AxiIcNumMgr`` = 3, the register slice's ``AxiSliceDepth`` = 2, the host bridge's FIFO
depths ``HostCdcDepth`` and ``HostCdcRDepth`` = 8); the bound checkers assert the bound:

* ``nj_power_axi_mon``, per direction: at a manager port of the interconnect, its input
  slice, the 16 it counts and the responses in its output slice (``AxiIcMgrPortMaxTxn`` =
  20); at a subordinate port, at most every manager's 16 (``AxiIcSubPortMaxTxn`` = 48). The
  monitors hold the larger, 48: 6 bits.
* ``nj_power_qactive``, per direction at ``s_axi``: a full request FIFO, a full host
  manager port and a full response FIFO, 8 + 20 + 8 = 36: 6 bits (the host slave's
  SoC-face drain keeps at most as many open).
* ``nj_power_host_gate``, AWs presented downstream whose last W beat has not passed: one
  presented and not accepted, two in the interconnect's input slice and the 16 it counts
  (an AW stays counted until its B, which follows its last W beat), 19: 5 bits.

Latencies
---------

All figures in cluster cycles (``clk_i``), from the first rising edge of ``clk_i`` at which
the synchronizer's first flop samples the new QREQn value:

* RUN to REQUEST: 3 (two synchronizer flops, then the state register); ``host_stop_o`` and
  ``dma_launch_stop_o`` rise with REQUEST.
* Host gate closed: 1 after REQUEST.
* Quiet condition registered: 1 after the gate has closed; QACCEPTn falls 1 cycle later.
  An idle cluster therefore accepts 6 cycles after QREQn is sampled low (target: at most
  20). The figure measured at the top level is printed as ``PERF qch_accept_cycles``
  (cluster cycles from QREQn falling to QACCEPTn falling, counted by the bench at falling
  edges of ``clk_i``, so it includes the asynchronous sampling phase): 6 to 7 at both
  configurations (``power_quiesce``, seeds 5 and 6: 6 and 7 in each). A denial by the
  timeout of 256 measured 263.
* STOPPED to EXIT: 3 after QREQn is sampled high; QACCEPTn rises 1 cycle later (4), and the
  gate reopens with EXIT. Out of reset the same: with QREQn high at the release, QACCEPTn
  rises 4 cycles after the release (``PERF power_reset_exit_cycles`` = 4 in every reset of
  the three power benches), 6 after the cluster's ``rst_ni`` pin (the top-level bench
  counts falling edges of ``clk_i`` from the pin's release, 7, as ``PERF
  qch_reset_exit_cycles`` in every reset of the top-level Q-channel and power tests at both
  configurations); with QREQn low through the release, 4 after QREQn is sampled high
  (``PERF power_reset_stopped_exit_cycles`` = 4 in the unit benches; ``PERF
  qch_reset_stopped_exit_cycles`` = 4, QREQn rising to QACCEPTn rising, in
  ``qch_reset_stopped`` at both configurations).
* Denial: QDENY rises 1 cycle after the deny reason is registered. For the timeout the
  drain count starts in the cycle after the gate is seen closed and the reason is taken
  ``timeout_i`` cycles later, so QDENY rises ``timeout_i`` + 2 cycles after the gate closed
  (``timeout_i`` + 6 after QREQn is sampled low: 26 for 20, 6 for 0). ``evt_deny_o`` pulses
  in the first cycle of DENIED. DENIED to CONTINUE: 3 after QREQn is sampled high, RUN 1
  later. For activity the reason is registered twice (the gate's waiting register, then
  the controller's), so QDENY rises 3 cycles after the first cycle in which the request
  waits: 6 after QREQn is sampled low for a host request already presented below the gate
  and not accepted (``PERF power_stalled_read_deny_cycles``, both configurations).
* Drain: once the last transaction on a watched port completes (B or last R), QACCEPTn
  falls 3 cycles later (the port idle in the next cycle, the quiet condition registered one
  cycle later, QACCEPTn one after that); once a hart's status turns quiet, 2 cycles later.
  For an instruction refill the L1 must also have answered: its write cycle and response
  follow the last R beat by one cycle each and its idle register by one more, so QACCEPTn
  falls 6 cycles after the refill's last R beat (7 when the L1's lookup stage was busy in
  the write cycle; from the RTL, not measured).
* QACTIVE: 1 SoC cycle after a host request, 2 after a DMI request, appears at the SoC face, 3
  SoC cycles after an external interrupt line or the cluster's busy level changes, 3 SoC
  cycles after the SoC count of ``mtime`` reaches the least ``MTIMECMP`` (at the sixth SoC
  edge after the ``rtc_i`` edge at the latest).
* Timer crossing: a change of ``mtimecmp_min_i`` is taken by the crossing in the next cycle
  when it is idle, and the next one about 6 cluster and 5 SoC cycles later (the
  acknowledge's round trip); the quiet condition waits for it. ``power_timer`` measured the
  accept 10 cycles after QREQn was sampled low with a second value waiting (6 without).

The SoC's Q-channel controller adds its own synchronization of QACCEPTn and QDENY.

mtime
-----

``nj_power_mtime`` keeps the cluster's ``mtime`` (registers chapter, ``MTIME``) where a
clock runs while the cluster clock is stopped:

* SoC domain: ``rtc_i`` through a two-flop synchronizer (``nj_cdc_sync``, reset 1); a rising
  edge (a cycle with the synchronized level 1 after one with it 0; a level high at the reset
  release is no edge) increments a 64-bit count and loads its Gray code into a register in
  the same cycle. The count, the Gray register and the copy below take ``soc_sys_rst_ni``.
* Cluster domain: the Gray register through one ``nj_tech_sync`` per bit, decoded (bit i is
  the XOR of bits 63 to i, a prefix in six levels) into the register ``mtime_o``, reset by
  ``sys_rst_ni``. Consecutive counts differ in one bit and, with ``rtc_i`` at most a quarter
  of ``soc_clk_i``, are at least four SoC cycles apart, while the crossing's maximum delay
  (one cluster period) bounds the skew between bits: every value sampled is one the count
  held, so ``mtime_o`` never tears and never decreases. While ``clk_i`` is stopped the
  count goes on; the first cluster cycles after the restart sample its current value.
* Compare: ``mtimecmp_min_i`` crosses to the SoC domain through ``nj_cdc_handshake``
  whenever it differs from the value the crossing last took (reset all ones on both sides,
  the reset value of every ``MTIMECMP``, and the least value while no hart has
  ``mie.MTIE`` set); the SoC side compares the count with its copy in
  two registered stages (the 32-bit halves, then their combination) into the QACTIVE term.

Latency of an ``rtc_i`` edge: the SoC count 3 SoC edges later (the first samples the level),
``mtime_o`` 3 cluster edges after that, 9 to 14.5 ns at 400 and 500 MHz (measured 10 to 13 ns
in the unit benches); the control block registers it once more (registers chapter).

Clock-gate enables
------------------

The core complex gates three leaves of ``clk_i`` per hart through ``nj_tech_clk_gate``
(core complex chapter): the integer core runs while ``run && !(sleep && (irq & mie) == 0)``;
the FPU while its subsystem has an operation in S1 or in the FPU; the stream units while one
is active, stream semantics are enabled, a flush is pending or the core presents a
configuration access. Each enable is also forced on while the core complex's reset is
asserted, so every flop behind a gate sees clock edges during reset and is reset without
test mode. The power controller does not change these enables: a quiesced cluster's harts
are parked or asleep, so their core clocks are already gated, and the SoC stops the root
clock after the accept. Each hart's gated cycles are counted by the control block's
per-core ``gated cycles`` counter (``nj_perf_event_t.cycle_gated``); denials by the
cluster's Q-channel denial counter (``evt_i.qch_deny``).

Software
--------

In an SoC the power controller, not the host's software, drives the Q-channel. The driver's
``nj_quiesce`` and ``nj_unquiesce`` (driver chapter) call the register-access layer's
``qchannel`` hook: the testbench's DPI back end drives QREQn and waits for QACCEPTn or
QDENY; with the memory-mapped back end, the SoC supplies the hook (integration chapter).

Verification
------------

Bound checkers (``dv/assert/power``): during reset the state is STOPPED with QACCEPTn and
QDENY low and the stops high; QACCEPTn and QDENY never both asserted; QACCEPTn falls
only while the synchronized QREQn is low and the controller is in REQUEST, rises only from
EXIT; QDENY rises only from REQUEST and falls only while QREQn is high; every denial pulses
``evt_deny_o`` once; no host AW or AR handshake passes the gate while it is closed; no W
beat passes before its AW has been presented downstream, and every W beat whose AW has
passes; the gate never withdraws a presented valid; in the first cycle of STOPPED every
watched port is idle (nothing presented, nothing outstanding), and later in STOPPED a
watched port is busy only while some hart is not quiet (a hart woken by an interrupt may
start transactions, see "What stops and what waits"; nothing else may); the transaction
counters stay within the bounds of "Counter widths", and no B or last R arrives at a count
of 0; while ``sys_rst_held_i`` is high the next quiet condition is false;
the SoC changes QREQn only in RUN, STOPPED and DENIED; the SoC count of ``mtime`` steps by
at most one per SoC cycle and its Gray register encodes it, ``mtime_o`` never decreases, and
the SoC copy of the least ``MTIMECMP`` changes only on a transfer of the crossing. The unit
benches (``dv/unit/power``, ``power_ports``, ``power_sensor_node``) toggle ``rtc_i`` in
every test and check ``mtime_o`` at every cluster edge against their count of its edges;
``power_timer`` stops the cluster clock for 4,000 SoC cycles after an accept (QACTIVE rises
when the count reaches the compare value, ``mtime`` advances by the edges of the stop),
and ``power_ndmreset`` drops an outstanding transaction on every watched port. The unit
benches hold ``sys_rst_held_i`` and ``soc_face_hold_i`` low; the top-level tests drive them
through the reset tree.
The top-level Q-channel agent and its tests are written from this chapter by the
verification team (test plan, "Power").
