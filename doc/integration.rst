Integration guide
=================

This chapter is for the SoC integrator: the ports of ``nj_cluster``, its clocks, resets and
crossings with their constraints, the address map, the boot and wake flow, the interrupt
outputs and the configuration parameters.

Parameters
----------

``CfgSel``
   0 selects ``edge_main``, 1 selects ``sensor_node`` (``nj_cfg_pkg::CfgSelEdgeMain``,
   ``CfgSelSensorNode``).
``Cfg``
   The configuration record, ``nj_cfg_pkg::cfg_select(CfgSel)`` by default. An integrator may
   pass a record of its own; ``nj_cfg_pkg::cfg_check`` rejects an inconsistent one at
   elaboration (``$error``). ``Cfg.ClusterBase`` places the 1 MiB window (aligned to 1 MiB)
   and ``Cfg.BootAddrReset`` is the reset value of ``BOOT_ADDR``.

Ports
-----

=========================  =====  ============  ==============================================
port                       dir    clock         function
=========================  =====  ============  ==============================================
``clk_i``                  in     --            cluster clock, 500 MHz
``rst_ni``                 in     async         cluster reset, active low; synchronized inside
``soc_clk_i``              in     --            SoC clock of the AXI faces, 400 MHz
``soc_rst_ni``             in     async         SoC-side reset, active low; synchronized inside
``test_mode_i``            in     static        bypasses reset synchronizers, opens clock gates;
                                                0 in functional operation (reset reaches
                                                every flop without it)
``hart_id_base_i[31:0]``   in     static        ``mhartid`` of hart 0; hart h reads base + h
``s_axi_*``                --     soc_clk_i     AXI4 subordinate, 64-bit data, 32-bit address,
                                                4-bit ID, INCR/FIXED/WRAP, narrow transfers;
                                                up to 36 reads and 36 writes open, each
                                                direction answered in acceptance order; one
                                                W beat taken ahead of its AW at most
``m_axi_*``                --     soc_clk_i     AXI4 manager, 64-bit, 8-bit ID: instruction
                                                refills outside the window and the cores'
                                                external loads and stores
``d_axi_*``                --     soc_clk_i     AXI4 DMA manager, ``Cfg.DmaDataWidth`` data,
                                                4-bit ID (always 0), INCR bursts of the bus
                                                size inside 4 KiB pages (:doc:`dma`)
``irq_ext_i[N-1:0]``       in     async level   external interrupt per hart (``mip.MEIP``)
``rtc_i``                  in     async         real-time clock; ``mtime`` counts its rising
                                                edges on ``soc_clk_i``, also while
                                                ``clk_i`` is stopped (at most
                                                ``soc_clk_i``/4)
``irq_eoc_o``              out    clk_i         end of computation (all woken harts done)
``irq_dma_o``              out    clk_i         DMA completion (any transfer; ``IRQ_ENABLE``)
``irq_err_o``              out    clk_i         error summary (uncorrectable ECC)
``qreqn_i``                in     async         AMBA Q-channel QREQn (synchronized inside);
                                                either level at reset release
``qacceptn_o``             out    clk_i         QACCEPTn (reset 0), register
``qdeny_o``                out    clk_i         QDENY (reset 0), register
``qactive_o``              out    soc_clk_i     QACTIVE (register; works with ``clk_i``
                                                stopped)
``dmi_*``                  --     soc_clk_i     debug module interface (valid/ready request
                                                and response, 7-bit address; :doc:`debug`)
``mbist_*``                --     clk_i         MBIST access to the banks, effective in test
                                                mode only (:doc:`tcdm`)
=========================  =====  ============  ==============================================

The three interrupt outputs are levels in the cluster clock domain; synchronize them on the
SoC side.

Q-channel
---------

The cluster is a Q-channel device for clock gating (power controller chapter). The SoC's
Q-channel controller lowers QREQn; the cluster stops new host transactions and DMA launches,
waits up to ``QCH_TIMEOUT`` cycles for the AXI ports, the DMA and the FP subsystems to drain
while every hart is parked or in WFI, and then lowers QACCEPTn (the SoC may stop ``clk_i``)
or raises QDENY. Synchronize QACCEPTn and QDENY into the controller's clock domain. QACTIVE
rises for host requests at the SoC face of the host slave (also while ``clk_i`` is stopped),
external interrupts, DMI requests, a pending timer interrupt (``mtime`` and its compare run
on ``soc_clk_i``, so a timer that expires while ``clk_i`` is stopped raises QACTIVE) and a
busy cluster; the controller should leave STOPPED when it sees QACTIVE. A host access while
stopped waits in the cluster's CDC FIFOs and completes after the exit; keep ``soc_clk_i``
running. An idle cluster accepts within 6
cluster cycles of QREQn being sampled low.

The cluster resets as the AMBA Low Power Interface Specification's device does (Q-Channel
interface, "Device reset"; power controller chapter, "Q-channel states"): QACCEPTn and QDENY
are low while ``rst_ni`` is asserted (QACTIVE low while idle), and QREQn may have either
level when the reset is released. With QREQn high at the release the cluster leaves reset
in Q_EXIT and raises QACCEPTn at the sixth rising edge of ``clk_i`` after ``rst_ni`` rises
(Q_RUN). With QREQn low it stays in Q_STOPPED until the controller raises QREQn, and
QACCEPTn rises 4 cycles after QREQn is sampled high. Until then the host cannot load or
start a program: host accesses wait in the host slave's CDC FIFOs (nothing is dropped) and
raise QACTIVE, which the controller should take, as in any Q_STOPPED, as the request to
raise QREQn; a controller that waits for software instead must raise QREQn before the host's
first access (the driver's ``nj_open`` reads the identification registers). The harts stay
parked, DMA launches wait, and the TCDM initializes while ``clk_i`` runs. Keep ``clk_i``
running while the reset is released (reset rule below); afterwards the SoC may stop
``clk_i`` in this Q_STOPPED as in any other (the memory initialization then waits for the
clock) and must restart it before it raises QREQn.

The driver's ``nj_quiesce`` and ``nj_unquiesce`` do not touch a register: they call the
register-access layer's ``qchannel`` hook. With the memory-mapped back end the SoC supplies
that hook, the code that asks its own Q-channel controller (or power-management firmware)
to request or end the quiesce and reports the outcome::

  static nj_status_t soc_qch(void *arg, nj_qch_op_t op, uint64_t timeout)
  {
      /* op == NJ_QCH_QUIESCE: request, wait for accept (return NJ_OK) or denial
       * (complete the handshake, return NJ_ERR_BUSY); NJ_QCH_RESUME: end the stop. */
  }

  nj_ral_t ral;
  nj_ral_mmio_ctx_t ctx;
  nj_ral_mmio_init(&ral, &ctx, NJ_BASE);
  nj_ral_mmio_set_qchannel(&ctx, soc_qch, my_controller);
  nj_t *c = nj_open_ral(&ral, &status);

Without a hook both calls return ``NJ_ERR_NOT_SUPPORTED``.

Clocks, resets and crossings
----------------------------

* ``clk_i`` and ``soc_clk_i`` are asynchronous to each other. Crossings: one gray-pointer
  asynchronous FIFO per AXI channel (``nj_axi_cdc_bridge``, depth 8) for the host slave and
  for the narrow master, and the DMA manager's own bridge (``nj_dma_cdc_bridge``: AW, W, AR
  and B depth 8, R depth 16, data ``Cfg.DmaDataWidth``); two-flop synchronizers for
  ``irq_ext_i`` (into ``clk_i``) and ``rtc_i`` (into ``soc_clk_i``); ``mtime``'s Gray-coded
  count into ``clk_i``, one synchronizer per bit, and the least ``MTIMECMP`` into
  ``soc_clk_i`` through a handshake crossing (power chapter, "mtime"); the reset
  sequence's request, acknowledge and cluster system reset, one synchronizer each (AXI
  chapter, "Reset sequence after ndmreset").
* Constraints (``syn/nj_cluster.sdc``, next section): the gray pointers and the FIFO storage
  read paths between the domains are bounded by ``set_max_delay`` of the shorter clock
  period; every synchronizer chain is kept whole and its stages are bounded
  (synchronizers, below); the level inputs are ``set_false_path`` into their first
  synchronizer flop.
* Reset: assert ``rst_ni`` and ``soc_rst_ni`` together for at least four cycles of the slower
  clock with both clocks running; release in any order. Each is deasserted synchronously
  inside. AXI transactions in flight across a power-on reset are lost; the host must not
  reset one side alone while traffic is open.
* ``ndmreset`` (debug chapter, "Reset and ndmreset") does not reset the SoC, and the cluster
  keeps the AXI rules at ``s_axi``, ``m_axi`` and ``d_axi`` across it: ``m_axi`` and
  ``d_axi`` each pass an ``nj_axi_face_drain`` and ``s_axi`` an ``nj_axi_sub_face_drain``,
  and the system reset is held until the SoC has answered every transaction accepted at
  ``m_axi`` and ``d_axi`` and the host has taken every answer owed at ``s_axi`` (AXI
  chapter, "Reset sequence after ndmreset"; ``dmstatus.ndmresetpending`` stays 1
  meanwhile). A SoC memory that never answers an accepted transaction, or a host that never
  takes an answer at ``s_axi`` or never sends the W beats it owes there, therefore keeps
  the cluster in reset after ``ndmreset``. At ``m_axi`` and ``d_axi`` a W beat is presented
  one cycle after its AW's AWVALID at the earliest, and ``m_axi`` presents no AW while four
  accepted AWs still owe W beats. During the sequence ``s_axi`` accepts no AW or AR (they
  wait for the release), takes the W beats still owed and drops them, and answers every
  transaction accepted before it whole: one B per AW after its last W beat, ARLEN + 1 R
  beats with RLAST on the last; a B or R presented when the sequence starts keeps its
  payload until taken, and every other answer is SLVERR (R data 0). A write answered
  SLVERR may have taken effect in part or in whole. The host's W beats and its taking of
  answers must therefore not depend on a new ``s_axi`` transaction during the sequence
  (an SoC DMA that issues a write's AW before it reads the write's data from this cluster
  would wait for ever, and the cluster with it).
* No loopback: the SoC must not route a transaction of ``m_axi`` or ``d_axi`` back into
  this cluster's ``s_axi``. During the reset sequence ``s_axi`` accepts no AW or AR, so such
  a transaction not yet accepted there when the sequence starts would never be answered at
  ``m_axi`` or ``d_axi`` and the cluster would stay in reset.

Timing constraints
------------------

``syn/nj_cluster.sdc`` constrains the whole cluster (units ps, ASAP7): ``clk`` on ``clk_i``
at 2000 (500 MHz) and ``soc_clk`` on ``soc_clk_i`` at 2500 (400 MHz), both met at the slow
corner (``WC``: SS libraries) for setup and at the fast corner (``BC``: FF libraries) for
hold. Every port has a delay: the SoC-side ports (``s_axi_*``, ``m_axi_*``, ``d_axi_*``,
``qreqn_i``, ``qacceptn_o``, ``qdeny_o``, ``qactive_o``, ``dmi_*``) 30 % of the SoC period
on ``soc_clk`` in each direction, the cluster-side outputs and the MBIST port 30 % of the
cluster period on ``clk``; the remaining inputs are timing exceptions. These are maximum
delays; the minimum delays are 0 (the SoC's registers change no earlier than the clock's
edge at the cluster's pin and need no hold time after it). The clocks are not declared
asynchronous: a clock-group declaration would cut the crossings, whose bound is then never
checked. Before placement every register is at the clock root (ideal clocks), as every
partition's clock pin is in the layouts (layout partitions, below).

Timing exceptions
~~~~~~~~~~~~~~~~~

Every exception in ``syn/`` has its reason beside it in its SDC; this is the complete list
(``grep -rn -E 'set_(false_path|max_delay|min_delay|multicycle_path|clock_groups)' syn/``).

``syn/nj_cluster.sdc`` (the whole cluster and the assembled timing):

* ``set_max_delay 2000 -from soc_clk -to clk`` and ``-from clk -to soc_clk``: the gray
  pointers into their synchronizers and the CDC FIFO storage read by the other domain. One
  period of the faster clock, so the bits of one pointer value arrive within one period of
  either clock; the synchronizer resolves the rest. Not a false path, so the bound is
  checked (the paths are timed in the capture clock's group).
* ``set_false_path -hold -from soc_clk -to clk`` and ``-from clk -to soc_clk``: the two
  clocks have no phase relation, so a hold check between them ties no real capture edge to
  its launch edge (every crossing ends in a synchronizer, or in FIFO storage read only after
  its gray pointer has crossed); without it ``qreqn_i``, timed on ``soc_clk``, shows a
  same-edge hold check into its synchronizer's first flop.
* ``set_false_path -from irq_ext_i rtc_i``: asynchronous levels, each straight into a
  two-flop synchronizer (``nj_cdc_sync``).
* ``set_false_path -from rst_ni soc_rst_ni``: asynchronous resets into the reset
  synchronizers (``nj_rst_sync``); the synchronized trees are timed after placement
  (recovery and removal).
* ``set_false_path -from test_mode_i``: static in function (0); it only bypasses the reset
  synchronizers and opens the clock gates in test.
* ``set_false_path -from hart_id_base_i``: a strap, constant while the cluster runs.
* ``set_max_delay 200`` from each stage of every synchronizer chain to the next (also in
  ``syn/part/partition.sdc`` and in the layouts of ``nj_power``, ``nj_debug`` and
  ``nj_dma_cdc_bridge``): synchronizers, below.

``syn/part/partition.sdc`` (``make synth``, every edge_main partition but the crossbar):

* ``set_max_delay 2000`` in both directions between ``clk`` and ``soc_clk``, in the
  partitions with ``soc_clk_i``: the crossings inside the partition, as above.
* ``set_false_path -from rst_ni blk_rst_ni init_rst_ni sys_rst_ni`` and ``-from soc_rst_ni
  soc_sys_rst_ni``: the unit's asynchronous resets leave reset synchronizers; their trees
  are unbuffered before placement, so synthesis does not time them.

``set_false_path -from rst_ni``, for the same reason, in ``syn/part/nj_tcdm_xbar.sdc``,
``syn/core/nj_core.sdc``, ``syn/fetch/nj_l1_icache.sdc``, ``syn/fpu/constraint.sdc``,
``syn/tcdm/constraint.sdc`` and ``syn/tcdm/constraint_bank.sdc`` (unit synthesis).

``set_max_delay 2000`` in both directions, the crossing bound as above, in the layouts'
``syn/pnr/nj_dma/nj_dma.sdc``, ``syn/pnr/nj_dma_cdc_bridge/nj_dma_cdc_bridge.sdc``,
``syn/pnr/nj_debug/nj_debug.sdc`` and
``syn/pnr/nj_power/nj_power.sdc``.

``set_false_path -from rtc_i irq_ext_i`` in the ``nj_power`` layout
(``syn/pnr/nj_power``): the cluster's asynchronous levels, as above, each straight into a
two-flop synchronizer of the SoC domain.

``set_false_path -from hart_id_i`` in the ``nj_core`` layout (``syn/pnr/nj_core``): the
hart-ID strap plus the hart's index, constant while the cluster runs (the cluster's false
path from ``hart_id_base_i``).

``set_false_path -from hart_idx_i`` in the ``nj_stream`` layout (``syn/pnr/nj_stream``): the
core complex's hart index in the requester field of every TCDM request, a constant tied at
the cluster level.

There is no ``set_multicycle_path``, no ``set_clock_groups`` and no ``set_min_delay`` in
``syn/``. The layouts' SDCs (``syn/pnr``) carry no exception but the crossing bound and the
``nj_core`` and ``nj_stream`` straps and the synchronizers' stage bound: their
resets have input delays and are timed (recovery and removal) with the clock tree built.
The timing scripts (``syn/part/sta.tcl``, ``syn/sta_cluster.tcl``) add no exception; before
placement they report the clock groups only (data pins), leaving the recovery and removal
checks of the unbuffered reset trees to the placed design, and the synchronizers' stage
paths apart (``SYNC STAGES``, ``WORST group sync``).

Synchronizers
~~~~~~~~~~~~~

Every two-flop chain (``nj_tech_sync``: in ``nj_cdc_sync``, ``nj_cdc_fifo``'s pointer bits,
``nj_cdc_handshake`` and ``nj_rst_sync``, and the three crossings of the reset sequence in
``nj_cluster_resets``: the request into ``soc_clk_i``, its acknowledge into ``clk_i`` and
the cluster system reset into ``soc_clk_i``) is held in ``nj_power``, ``nj_debug``,
``nj_dma_cdc_bridge`` or the top level (the AXI CDC bridges, the reset and level
synchronizers, the reset sequence). Its flops are named ``sync_q[<stage>]``, and the flow
keeps it whole:

* synthesis (``syn/part/config.mk``, every ``make synth`` and layout synthesis):
  ``syn/part/sync_keep.tcl``, the yosys hook ``SYNTH_CANONICALIZE_TCL``, puts
  ``keep_hierarchy`` on each instance's module and ``keep`` on its cells and stage wires,
  so no pass flattens, merges, retimes or removes a stage or moves logic between stages
  (``syn/pnr/block_macros.tcl``, the hook of ``nj_fpss`` and ``nj_dma``, sources it);
* layout: ``syn/part/sync_dont_touch.tcl``, the OpenROAD hook ``POST_SYNTH_TCL``, marks
  the nets between each chain's flops and inverters ``dont_touch`` before the flow writes
  its first database, so no buffering or hold repair enters the chain (the cells are not
  marked: OpenROAD connects no clock tree to a ``dont_touch`` cell and buffers no reset net
  that reaches one; the flow only resizes them); its input (bounded by the crossing's
  maximum delay) and its output net stay free;
* timing: ``set_max_delay 200`` from every stage to the next in each SDC of a partition
  with chains (``syn/nj_cluster.sdc``, ``syn/part/partition.sdc``, the layouts of
  ``nj_power``, ``nj_debug`` and ``nj_dma_cdc_bridge``), found by the flops' names; it
  leaves at least 1800 of the 2000 cluster period (2300 of the 2500 SoC period) for a
  metastable first stage to resolve and keeps the flops of a chain next to each other.
  Before placement a stage path takes 139 ps with its setup at WC (+61.3 ps in the
  ``nj_power`` screen).

A partition that gains a chain needs the SDC block of these (the hooks find chains in every
partition).

Partition budgets
~~~~~~~~~~~~~~~~~

``make synth`` times each unit alone and ``make pnr`` lays out sensor_node in partitions,
each with the port delays of its own SDC. Delays are from the clock root: a partition's
budget includes its own clock insertion delay, and its capture registers gain theirs. The
rule: for every signal from partition A to partition B, A's output delay plus B's input
delay is at least the period, so A's budget (period minus output delay) and B's budget
(period minus input delay) add up to no more than one cycle. The assembled timing
(``make sta-cluster``) checks the sum on the real paths. Classes (cluster clock, 2000):

=======================================  ========  ========  ===========================
signal                                   sender    receiver  budgets (sender + receiver)
                                         out       in
=======================================  ========  ========  ===========================
register output (the default between     1500      500       500 + 1500
units: every signal leaves a register)
TCDM request (master register to the     1500      500       500 + 1500 (arbitration,
crossbar)                                                    request mux)
TCDM grant, crossbar to the master's     500       1500      1500 + 500
request queue (combinational from the
request)
crossbar request mux to the bank         600       1400      1400 + 600
input register
bank response (SRAM output and           600       1400      1400 + 600
correction) into the crossbar's
response mux
crossbar response mux to the master's    300       1700      1700 + 300
input register
bank reservation clear, ORed over the    1400      800       600 + 200 (OR) + 1200
banks and back into every bank
SoC-side register output between two     1900      600       600 + 1900
partitions (``soc_clk``, 2500)
a partition's port that is a cluster     750       750       as ``syn/nj_cluster.sdc``
pin on ``soc_clk`` (AXI, DMI, QACTIVE)                       (30 % each side)
L1 lookup arbiter's grant to the L0      600       1400      1400 + 600
L0 hit answer to the core's fetch/       800       1200      1200 + 800
decode register (from the PC register)
core complex logic between two           --        +100      sender + 100 + receiver
partitions (data-port and stream port
muxes, stream index decode, clock-
enable gating of the core's handshakes,
CAQ retirement sum)
TCDM request of the core, FP LSU or      1600      500       400 + 100 (mux) + 1500
stream unit through its core complex
mux to the crossbar
TCDM grant through the core complex mux  500       1600      1500 + 100 + 400
TCDM response through the core complex   300       1800      1700 + 100 + 200
mux to the master's input register
AXI-to-TCDM response (FIFO read select)  1200      800       800 + 1200
to the interconnect
FP issue stage's stream operand pop      1300      700       700 + 1300
FP hazard stage's stream write           1100      900       900 + 1100
reservation
FPU result registers through             1400      600       500 (``nj_fpu``) + 100
``nj_fpss`` to a write stream's FIFO                         (``nj_fpss``) + 1400
(``strm_wr_push_o``,
``strm_wr_data_o``)
DMA destination ready: the TCDM lanes'   1500      800       500 + 300 (``nj_dma``) +
``dst_ready_o`` register or the write                        1200
slice's ready flop (``nj_dma``) through
the destination select to the
realignment's ``out_ready_i``
DMA realignment's readies (from          800       --        1200 + 800 (``nj_dma``'s
``out_ready_i``) into ``nj_dma``'s read                      read slice and row FIFO)
slice and row FIFO
DMA read engine's ready to the bridge's  --        1350      1350 (``nj_dma``'s slice
``r_ready_i`` (the read slice's ready                        flop and an AND) + 650
flop of ``nj_dma`` and an AND)
DMA realignment's ``tcdm_ready_o`` to    800       1250      1200 + 50 (wire) + 750
the TCDM lanes' ``src_ready_i``
DMA lanes' ``err_o`` (from               500       --        1500 + 500 (``nj_dma``'s
``src_ready_i``) into the kill table                         kill table)
DMA block register output through one    1500      600       500 + 100 + 1400
gate of ``nj_dma`` into another block
=======================================  ========  ========  ===========================

The partition SDCs give these figures beside the ports they apply to, each with the
interface it comes from (:doc:`interfaces`). A SoC-side output that reads CDC FIFO storage
written in the cluster domain is a crossing path: the bound of 2000 less its output delay
of 750 leaves it 1250.

Hold budgets. The maximum delays above are the setup budgets (``-max`` in the SDCs); every
port also has a minimum delay (``-min``), its hold budget. The rule: for every signal from
partition A to partition B, A's minimum output delay plus B's minimum input delay is at most
0, so the earliest change A guarantees (its output may change no earlier than minus its
minimum output delay after the clock root) is no earlier than the one B takes (its minimum
input delay). The split point is the earliest change of a register output, 100 ps after its
partition's clock pin at the fast corner: the least clock tree a layout gives its registers,
taken as 65 ps (about two thirds of the least measured, ``nj_fpu``'s 93.8 ps at BC), and the
platform's flip-flop clock to output into a short wire, 34.4 ps at FF. So every cluster-clock
input of a layout SDC has a minimum input delay of 100 and every output a minimum output
delay of -100. Each side meets its budget in its own layout: a sender whose registers are
clocked earlier, or whose output follows an input through logic, by hold repair at its
outputs; a receiver whose capture registers are clocked later, by hold repair at its inputs
(the flow's ``repair_timing`` inserts the delay there, as far as the input's setup budget
allows). SoC-side ports are cluster pins: minimum delays 0 (timing constraints, above), but
for the SoC-side resets, which leave the cluster's SoC-domain reset synchronizer (100).

Every partition's clock pin is at the cluster's clock root, ``nj_dma``'s five cluster-clock
pins included (``clk_i`` for its own registers and one clock port per block macro: layout
partitions, below), so ``nj_dma``'s SDC has the plain classes like every other: its
cluster-clock inputs in from 100, ``tcdm_gnt_i`` included (the crossbar's grants are
combinational from the registered requests of partitions all clocked at the root), its
outputs changing from 100 (minimum output delay -100). Its blocks' SDCs are from their own
clock pins, also at the root: 100 both ways. One figure serves both corners;
at WC the trees and the flops are slower, so the budgets hold there with margin.

A partition whose own path is longer than its side of a class fails its layout's timing
(the budget is not moved to hide it); the partition SDCs give the few signals inside a unit
that do not leave a register their own figures beside them.

Timing results
~~~~~~~~~~~~~~

Before placement (ideal clocks, no wires), OpenSTA on the yosys netlists, data pins only;
setup at the slow corner (WC), hold at the fast corner (BC); slack in ps. Run times are wall
clock on the shared 8-core machine, beside the other jobs named with each run; peak memory
is the largest process.

``make synth CFG=edge_main``, one partition at a time with ``syn/part/partition.sdc``
(``syn/part/nj_tcdm_xbar.sdc`` for the crossbar, ``syn/part/nj_core_complex.sdc`` for the
core complex), all ten in one run on the RTL of commit ``476956a`` (main's partitions differ
from it by one comment in ``nj_power``), beside simulations. WC setup is the worst data
path; the synchronizer stages (``sync``: each stage-to-stage path of an ``nj_tech_sync``
chain, bounded to 200 ps) are given apart; BC hold is the worst endpoint of any kind. The
yosys run is the flow's two yosys steps (canonicalization and synthesis) together, with the
larger peak:

=======================  ========  =====  ========  ========  ==========  ===================
partition                WC setup  sync   BC hold   cells     area (um2)  yosys run, peak
=======================  ========  =====  ========  ========  ==========  ===================
``nj_core_complex``      +108.5    --     +30.8     220,624   28,827      20 min 0 s, 0.8 GB
``nj_l1_icache``         +467.6    --     +43.7     61,335    14,569      1 min 16 s, 0.2 GB
``nj_tcdm_xbar``         +490.4    --     +34.2     189,476   23,001      5 min 24 s, 0.7 GB
``nj_tcdm_bank``         +407.8    --     +42.2     3,644     2,024       8 s, 0.2 GB
``nj_axi_interconnect``  +1100.9   --     +37.0     24,151    3,449       27 s, 0.2 GB
``nj_axi_to_tcdm``       +1021.5   --     +39.7     6,650     947         6 s, 0.2 GB
``nj_ctrl``              +718.5    --     +32.9     72,477    10,112      1 min 50 s, 0.4 GB
``nj_dma``               +283.8    +61.3  +32.3     230,192   32,862      3 min 58 s, 0.5 GB
``nj_power``             +972.8    +61.3  +30.8     2,863     453         11 s, 0.2 GB
``nj_debug``             +1006.5   +61.3  +32.0     2,399     287         6 s, 0.2 GB
=======================  ========  =====  ========  ========  ==========  ===================

The ten took about 38 minutes in one ``make synth`` (13:40 to 14:18, from 14:04 beside the
sensor_node synthesis too; largest yosys step 0.8 GB). Worst setup endpoints on the cluster
clock: the core complex's stream read-data FIFO storage
(``gen_stream[0].u_stream/u_rdata/u_fifo.store_q``) from the TCDM response port
(``tcdm_rsp_i``, in at 1700); the L1's prefetch-address register (``u_repl/pf_q``), the
crossbar's grant output (``port_gnt_o``, from ``hold_i``), the bank's response output from
its SRAM macro, the interconnect's manager AR skid buffer, the AXI-to-TCDM response output
(from its R FIFO's read pointer), the control block's AXI port beat counter
(``u_axi_port/beats_left_q``, from the register arbiter's write flag), the DMA launch unit's
extent product (``u_front/u_launch/prod_lo_q``), the power controller's copy of the
MTIMECMP value last sent to the SoC domain (``u_mtime/cmp_sent_q``) and the debug module's
abstract data register (``u_abstract/data0_o``, from ``dbg_rsp_i``). The SoC-clock sides meet
with more slack: ``nj_power`` +1370.0 (``rtc_i`` into the first flop of its synchronizer,
``u_mtime/u_rtc_sync``), ``nj_debug`` +1150.9 (``dmi_rsp_o``), ``nj_dma`` +986.3
(``soc_ar_o``). Every synchronizer stage, on either clock, has +61.3 ps: 165.0 ps required
(the 200 ps bound less the setup time), 103.8 ps from the first flop's clock through its
output to the second flop. At BC the worst hold endpoints are the stream unit's request stage
(``u_own_req``, core complex) and the power controller's busy flag into the first flop of
the QACTIVE level synchronizer, both +30.8 ps (a flop's output through one inverter into the
next flop); then the debug module's ``ndmreset`` delay register (+32.0), the first flops of
``nj_dma``'s synchronizers (+32.3), the control block's timer interrupt register (+32.9) and
the crossbar's out-of-range response stage (+34.2).

The whole sensor_node cluster (``make synth CFG=sensor_node`` and ``make sta-cluster
CFG=sensor_node``): after the assembled edge_main timing below.

``make sta-cluster CFG=edge_main`` (assembled) on the partition netlists of the table above:
the top level synthesized with the ten partition modules as black boxes (1 min 28 s, 0.4 GB)
and linked with the partition netlists (each partition once with its default parameters: the
eight core complexes use hart 0's, the 32 banks one bank's), 2,537,482 instances, 48
partition instances of 10 modules, 4 reset synchronizers; ``syn/nj_cluster.sdc`` (minimum
delays 0 at the cluster pins, no hold check across the two clocks, the synchronizer stages'
200 ps bound); ``syn/sta_cluster.tcl`` classifies every endpoint within 300 ps (WC setup) or
50 ps (hold) of failing by its path's start and end, and times the synchronizer chains'
stage-to-stage paths apart. The top level of commit ``13ea8fd`` (main's RTL, the host
slave's SoC-face drain included); one OpenSTA run per check:

========================================  ===========  ===========  ===========
group                                     WC setup     BC hold      WC hold
========================================  ===========  ===========  ===========
clock ``clk``                             -124,638.8   +3.1         +10.4
clock ``soc_clk``                         -112,245.6   -4.8         -8.3
inside one partition (start and end)      +61.3        +30.8        > +50
between partitions or with the top level  > +300       +28.8        > +50
clock-domain crossings (max delay 2000)   > +300       > +50        > +50
cluster ports                             > +300       -4.8         -8.3
from the reset synchronizers              -124,638.8   +34.3        > +50
synchronizer stages (218 paths)           +61.3        +34.3        +74.3
endpoints within the window               245          24,164       225
run time, peak memory (OpenSTA)           3 min 32 s,  3 min 39 s,  3 min 24 s,
                                          9.0 GB       9.1 GB       9.0 GB
========================================  ===========  ===========  ===========

* Setup meets on every data path at WC. No path between partitions, with the top level,
  through a cluster port or across the clocks is within 300 ps, so the run gives those groups
  as a bound. Inside the partitions the worst is the synchronizer stages' +61.3 ps (in
  ``nj_dma``, ``nj_power``, ``nj_debug`` and the top level), the figure of each partition
  alone; the report gives only each group's worst, so the data paths inside a partition
  have no figure of their own here (alone: the table above).
* Hold meets at BC everywhere but at one cluster port: -4.8 ps, ``s_axi_bready`` (minimum
  input delay 0) through one AOI21 into the host slave's SoC-face drain, its flag of a B
  presented and not taken (``u_body/u_soc_face/u_host_drain/b_held_valid_q``, an
  asynchronous-reset flop with a hold time of 9.4 ps), with ideal clocks before placement. The
  path is in the top level, which no layout partition holds, so its hold buffering falls to
  the SoC's top-level layout. The cluster clock's worst, +3.1 ps, is a cluster port too:
  ``mbist_en_i`` through one AND2 into the TCDM control's MBIST enable register
  (``u_body/u_tcdm/u_ctrl/bank_mbist_en_o``), with the pin's minimum input delay of 0 and
  ideal clocks (every other group's worst on that clock is above it). Between partitions the
  worst is +28.8 ps, the TCDM control's MBIST write-data register
  (``u_body/u_tcdm/u_ctrl/bank_mbist_wdata_o``) into the banks' SRAM macro data pins (top
  level to ``nj_tcdm_bank``); the boundaries into ``nj_ctrl`` (from ``nj_dma``,
  ``nj_core_complex``, ``nj_power``, ``nj_l1_icache`` and the top level) +30.8, ``nj_ctrl`` to
  ``nj_core_complex`` +32.1, ``nj_debug`` to ``nj_core_complex`` +33.6, ``nj_core_complex`` to
  ``nj_l1_icache`` +44.7, ``nj_debug`` to ``nj_power`` +44.9, the top level to ``nj_debug``
  +48.1, ``nj_tcdm_bank`` to the top level +48.7 (a bank's ECC syndrome into the TCDM's ECC
  report register, ``u_body/u_tcdm/u_ecc_report``), every other boundary over +50. Inside:
  ``nj_core_complex`` +30.8 (the stream unit's request stage, as alone), ``nj_debug`` +32.0,
  ``nj_ctrl`` and ``nj_power`` +32.9, ``nj_tcdm_xbar`` +34.2, ``nj_dma`` and the top level
  +34.3, ``nj_axi_interconnect`` +37.0, ``nj_axi_to_tcdm`` +39.7, ``nj_tcdm_bank`` +42.2,
  ``nj_l1_icache`` +43.7. ``nj_dma`` and ``nj_power`` have more than alone (+32.3, +30.8):
  their worst alone are crossings into a synchronizer's first flop, whose hold the cluster SDC
  does not check. The reset group's +34.3 ps is a reset synchronizer's own stage-to-stage path
  (``u_body/u_sys_ctrl/u_resets/u_rst_sync``). At WC the same ``s_axi_bready`` path is the
  worst hold (-8.3 ps; the flop's hold time 16.5 ps there), the cluster clock's worst +10.4 ps
  (a port path too), every other group over +50 ps.
* Reset group: ``u_sys_rst_sync`` drives every flop's reset of the cluster domain through one
  AO21x2 (the test-mode bypass), 98.2 ns before placement, and from there reaches data pins
  too: the core complexes' clock-gate enables (``u_core_clk_gate``), -124,638.8 ps. The SoC
  clock's worst, -112,245.6 ps, is in the same group (no other group's worst is that low).
  The trees are built after placement; the partitions do not time them either (their reset
  ports are false paths). Not a design failure before placement.
* ``syn/part/nj_core_complex.sdc`` gives the core complex's TCDM ports their classes
  (grant in at 1500, response in at 1700, request out by 500): the grant comes through the
  crossbar's arbitration from the requests of the same cycle (a core's LSU request register
  into the grant of a stream unit), which ``partition.sdc``'s generic input delay of 600
  would time 900 ps early.
* The layout partitions' budget check (below, for sensor_node) does not apply to edge_main:
  edge_main is not laid out, and its ``make synth`` SDCs do not split the cycle between sender
  and receiver (``partition.sdc`` has every input in at 600 and every output due by 1400, so
  both sides of a signal have 1,400 of the 2,000; the crossbar's SDC has its inputs in at 100,
  the banks' responses at 900, and its outputs due by 1900, the grant by 1500). The assembled
  run is edge_main's check of the sum on the real paths.

The whole sensor_node cluster on main's RTL (commit ``13ea8fd``: every register at the clock
root, ``nj_dma``'s blocks on their own clock and reset ports and its event registers on
``clk_evt_i``, its two register slices, the DMA bridge's flag flops, the SoC-face drains of
``m_axi``, ``d_axi`` and ``s_axi`` and the reset sequence), with the hold budgets and the
synchronizer constraints and hooks above:

* ``make synth CFG=sensor_node``: one flat run with ``syn/nj_cluster.sdc`` (about 15 min,
  14:04 to 14:19, beside the edge_main synthesis; the flow keeps every module above 1,000
  gate equivalents, and every synchronizer chain): the synchronizers' stage bound (200 ps)
  +61.3 ps, the worst data path +344.2 ps (the DMA launch unit's extent product,
  ``u_body/u_dma/u_front/u_launch/prod_hi_q``); 491,967 cells, 81,608 um2; the reset
  synchronizers' unbuffered trees into the core complexes' clock-gate enables -69.1 ns (the
  reset group, before placement). BC hold -4.8 ps, the ``s_axi_bready`` path into the host
  slave's SoC-face drain (as at edge_main, above); then +3.1 ps (the TCDM control's MBIST
  enable) and, on ``soc_clk``, +4.4 ps (``dmi_rsp_ready_i`` and ``dmi_req_valid_i`` into
  ``nj_debug``'s DMI crossing registers); all with ideal clocks.
* ``make sta-cluster CFG=sensor_node``: ``STA_PARTS_sensor_node`` is empty, so the top level
  is the whole cluster synthesized once more with every module kept (13 min 6 s, 1.1 GB),
  512,632 instances, 26 partition instances of 13 modules, 4 reset synchronizers;
  ``syn/sta_cluster.tcl`` classifies paths by the layout partitions
  (``STA_GROUPS_sensor_node``; ``nj_fpss`` with ``nj_fpu``, ``nj_dma`` with its four
  blocks). WC setup (43 s, 2.0 GB; 213 endpoints within 300 ps): no data path within
  300 ps of failing, between partitions or inside; the synchronizers' stages +61.3 ps (206
  paths); the reset group -32.3 ns before placement (``soc_clk`` -28.8 ns). BC hold (44 s,
  2.0 GB; 8,837 endpoints within 50 ps): every boundary at least +19.2 ps (the MBIST write
  data into the banks' SRAMs), ``nj_dma`` into ``nj_ctrl`` +30.8 ps and its other
  boundaries over +50 ps; inside every partition at least +30.8 ps; the crossings and the
  reset group over +50 and +34.3 ps; cluster ports -4.8 ps (the ``s_axi_bready`` path,
  before placement, as at edge_main; the cluster clock's worst +3.1 ps, the MBIST enable).
  WC hold (44 s, 2.0 GB; 227 endpoints within 50 ps): every group over +50 ps but the
  ports, -8.3 ps (the same path; the cluster clock's worst +10.4 ps); the synchronizers'
  stages +74.3 ps.
* Each layout partition cut from the ``make sta-cluster`` netlist of the RTL of ``548b103``
  (before ``nj_dma``'s block clock ports) and timed with its layout SDC at BC
  (``syn/part/sta.tcl``, before placement): with ideal clocks every register output
  misses its minimum output delay by 61.5 ps, the 65 ps of clock tree the rule counts; with
  65 ps of latency on the registers every output meets (at least +1.8 ps), and the inputs
  in from 100 meet. With 110 ps (``nj_fpu``'s tree at BC) the inputs in from 100 need up to
  15.9 ps of delay (``nj_l0`` -15.9, ``nj_l1_icache`` -10.1, ``nj_fpu`` -6.5, the DMA
  blocks -14.3 to -15.6 ps), and the SoC-side inputs (0) about the tree (``nj_debug``
  -111.2, ``nj_dma_cdc_bridge`` -106.9 ps).
* The layout partitions' budgets on the assembled paths (a check outside the flow, OpenSTA on the
  ``make sta-cluster`` netlist of ``fcfc2cf``, whose modules are the layout partitions of ``syn/pnr``): each
  partition instance's module, cut from that netlist, timed with its layout SDC by
  ``syn/part/sta.tcl`` (its own side of every class, with the cells it has in the cluster), and
  each of its ports' arrival or required time under that SDC; every endpoint within 1,500 ps of
  failing at WC (52,788) followed through the partition ports its worst path crosses (50,294
  crossings of 3,230 port bits), each crossing compared with that port's delay in the partition's
  SDC (an input: the path's slack plus its arrival at the port less the port's input delay is the
  receiver's side; an output: the port's required time less the arrival, the sender's); and, for
  70 port buses (every bus with a port within 150 ps of its SDC in the cut timing), the worst path
  of every endpoint through the bus compared the same way. Cells and area per instance, the
  largest where instances differ (``nj_core`` 35,021 and 35,123 cells, ``nj_fpss`` 26,426 and
  26,652, ``nj_l0`` 9,803 and 9,852); ``nj_fpss`` without its FPU and ``nj_dma`` without its four
  blocks, as laid out, their timing with the blocks inside; slack the worst over the instances:

  =======================  =====  ======  ========  ========  ========
  partition                inst.  cells   area um2  WC setup  BC hold
  =======================  =====  ======  ========  ========  ========
  ``nj_core``              2      35,123  4,472     +101.4    +30.8
  ``nj_l0``                2      9,852   1,282     +148.6    +36.7
  ``nj_stream``            4      10,767  1,487     -16.5     +31.5
  ``nj_fpss``              2      26,652  3,511     +78.6     +30.8
  ``nj_fpu``               2      22,097  2,823     +368.4    +37.4
  ``nj_tcdm_xbar``         1      11,071  1,382     +180.4    +34.2
  ``nj_tcdm_bank``         8      3,555   1,994     +97.8     +38.1
  ``nj_axi_to_tcdm``       1      7,064   1,008     +151.9    +39.5
  ``nj_axi_interconnect``  1      28,462  3,927     +360.8    +38.1
  ``nj_l1_icache``         1      19,059  5,712     +361.3    +32.2
  ``nj_ctrl``              1      29,436  3,966     +332.6    +32.9
  ``nj_dma``               1      36,625  5,244     +197.4    +34.3
  ``nj_dma_front``         1      28,329  3,460     +221.0    +37.0
  ``nj_dma_cdc_bridge``    1      26,220  3,671     +215.6    +34.3
  ``nj_dma_tcdm``          1      10,382  1,478     +169.7    +40.2
  ``nj_dma_realign``       1      6,341   922       +159.5    +42.0
  ``nj_debug``             1      1,630   203       +360.7    +33.5
  ``nj_power``             1      584     91        +382.5    +30.8
  in no partition          --     36,081  4,915     --        --
  =======================  =====  ======  ========  ========  ========

  Against the earlier check: the crossbar gains 92.7 ps (+87.7 before the order-matrix
  grant; worst endpoint the response output ``port_rsp_o``), ``nj_fpss`` loses
  7.7 ps (+86.3; worst ``strm_rd_pop_o`` and ``strm_wr_reserve_o``), ``nj_dma_front`` 83.4
  ps (+304.4; the launch unit's extent product above), and the DMA blocks ``nj_dma_realign``
  (+359.5), ``nj_dma_cdc_bridge`` (+242.7) and ``nj_dma_tcdm`` (+197.4) are timed with their
  SDCs' ready-chain budgets (worst ``row_ready_o``, the R FIFO's head register from
  ``r_ready_i`` and ``err_o``); the other rows move by less than 5 ps.

  One budget is exceeded, as before: the stream unit's side of the TCDM response through
  the core complex's port mux (in at 1800: 200 ps from the port into its registers). In
  every stream instance 74 endpoints take more, the worst 216.5 ps (-16.5 ps with its
  SDC): ``tcdm_rsp_i`` through the read-data path (``u_rdata``) into the FIFO head register
  (``u_rdata/u_fifo`` ``head_data_o``); on the assembled paths, with the crossbar's
  response mux as the driver, 60 of the 198 endpoints reached through ``tcdm_rsp_i`` in
  each instance are over, the worst by 21.6 ps (15.8 before). Those assembled paths meet
  with at least +701.3 ps (+689.5): the banks and the crossbar deliver the response long
  before the 1800 the class allows (at 946.5 ps on the worst path above). Every other
  crossing is within both sides' budgets, the tightest the FP subsystem's ``strm_flush_o``
  as sender (77.9 ps left of its 500: the flush register's fanout to both stream units),
  the bank's ``req_valid_i`` (86.3 ps left of its 600; 64.5 before) and ``nj_core``'s
  ``tcdm_gnt_i`` (95.1 ps left of its 400). Worst assembled path between partitions +387.1
  ps (+475.2; the FP subsystem's stream flush register into the stream address generators'
  counters), inside one partition +215.9 ps (+390.0; the DMA launch unit's extent product;
  the integer core's ``de_e_q`` into the fetch PC +403.6 ps, +454.1 before). All before
  placement: the stream unit's layout (README) closes with its clock tree, whose insertion
  delay its capture registers gain.

Layout partitions
~~~~~~~~~~~~~~~~~

``make pnr`` lays out sensor_node by unit, each distinct unit once (the eight banks are one
layout, the two core complexes' units one each), each at most 40,000 cells after synthesis,
one configuration (``syn/pnr/<partition>/config.mk``) and one SDC per partition. The core
complex (about 100,000 cells at sensor_node) is laid out along its sub-units: ``nj_core``,
``nj_l0``, ``nj_stream`` and the FP subsystem, which with its FPU is over a partition
(46,107 cells) and is split once more: ``nj_fpu`` is a partition of its own, laid out first
(``PNR_ABSTRACT`` in the Makefile), and ``make pnr`` writes its abstract (LEF and a timing
model per corner) after its layout; the ``nj_fpss`` layout puts that abstract's cell in
place of the FPU and places it as a macro, so every cell of the FP subsystem is in one of
the two layouts.

Floorplan: the core is sized from the synthesized area by ``CORE_UTILIZATION`` (45 % for
standard cells only, 40 % with macros; ``CORE_ASPECT_RATIO`` 1, ``CORE_MARGIN`` 2 um) unless
the ports need a longer die perimeter: the pin placer (``PPL-0024``) needs about 0.096 um
of perimeter per port on M4 and M5, so a partition with P ports needs a die side of at
least 0.105 x P / 4 um (10 % margin) and its utilization is lowered to fit (the crossbar,
2,840 ports: 25 %; the power controller, 1,530 ports for about 90 um2 of cells: 7 %). SRAMs
are the platform macros of the RAM wrappers (``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` of
``syn/part/config.mk``), placed with ``MACRO_PLACE_HALO = 2 2``. A block that is a macro of
another layout (``nj_fpu``, the four DMA blocks) has the platform's block power grid
(``BLOCK_grid_strategy.tcl``: pins on M5) and routes up to M5, at 35 % utilization for
routing on four layers; its parent (``nj_fpss``, ``nj_dma``) has the platform's grid for
block macros (``BLOCKS_grid_strategy.tcl``), which joins the blocks' M5 pins from M6.

Partitions at sensor_node (synthesis of each configuration by the flow's ``synth`` target;
ports in bits; floorplan: the flow's ``floorplan`` stage and the pin placer on its result;
slack: worst setup at the slow corner of the synthesized netlist with the partition's SDC,
ideal clocks, before placement):

=======================  ======  =========  ===================  =====  ====  =========  ======
partition                cells   area um2   macros               ports  util  die um     slack
=======================  ======  =========  ===================  =====  ====  =========  ======
``nj_power``             578     88         --                   1530   7     39.4       383
``nj_debug``             1393    184        --                   386    45    24.2       358
``nj_tcdm_bank``         3406    1979       2 fakeram_256x64,    456    40    74.9       167
                                            1 fakeram_512x8
``nj_dma_realign``       6333    930        --                   574    35    55.6       100
``nj_axi_to_tcdm``       6650    947        --                   468    45    49.9       122
``nj_stream``            8860    1265       --                   550    45    57.0       -555
``nj_l0``                9929    1292       --                   388    45    57.6       164
``nj_dma_tcdm``          9788    1408       --                   799    35    66.9       115
``nj_tcdm_xbar``         10868   1343       --                   2840   25    76.1       180
``nj_l1_icache``         18728   5686       2 fakeram7_64x256    933    40    124.0      361
``nj_fpu``               20845   2717       --                   297    35    89.3       365
``nj_axi_interconnect``  24151   3449       --                   2088   45    91.5       333
``nj_dma_cdc_bridge``    22729   3466       --                   840    35    103.0      --
``nj_fpss``              26522   3426       1 ``nj_fpu``         843    40    171.4      --
``nj_dma_front``         28178   3444       --                   854    35    103.7      288
``nj_ctrl``              29266   3944       --                   912    45    95.9       327
``nj_dma``               33843   4743       4 (the four DMA      1283   40    293.8      --
                                            blocks above)
``nj_core``              34743   4404       --                   1317   45    102.4      106
=======================  ======  =========  ===================  =====  ====  =========  ======

The cells, area and slack of ``nj_core``, ``nj_ctrl``, ``nj_fpu``, ``nj_dma_tcdm``,
``nj_dma_front`` and ``nj_tcdm_xbar`` (its arbiters' order matrix, TCDM chapter) are from
this release's RTL (the layout fixes), and so are the cells and area of
``nj_dma_cdc_bridge`` (its CDC FIFOs' flag flops; its slack before placement has not been
taken on that RTL, its insertion-delay screen is below); their ports and dies, and the
other rows, are from the earlier check (``nj_fpu`` has more ports: the forwarding selects
and the stream push strobes). The slack of ``nj_dma_realign`` and ``nj_dma_tcdm`` is with
their SDCs' budgets of the DMA ready chain (below), that of ``nj_dma_tcdm`` also with its
TCDM ports' budgets through ``nj_dma`` (budgets through a block macro, below: the grant in
at 1550). ``nj_dma``'s row is of its RTL without the head registers of its FIFOs and
without its register slices.

``nj_fpss`` and ``nj_dma`` are synthesized with their blocks' abstracts in place of the
blocks (``syn/pnr/block_macros.tcl``, the synthesis hook: the slang front end cannot import
a block as a black box here, as it gives the black box all the block's parameters, which
the abstract's cell lacks); their area is without the macros, their die with them. For
this check the abstracts came from the blocks' floorplans with their pins placed
(``generate_abstract`` from ``3_2_place_iop``); ``make pnr`` writes them from the finished
block layouts. Slack is not given for these two: the blocks' timing models in this check
are from unplaced cells.

The layouts run one at a time (``make pnr PART=<partition>``), in the table's order, which
also lays out every block before its parent.

The DMA engine (103,582 cells with all its units) is split like the FP subsystem: its front
end (register window, descriptor staging and launch), CDC bridge, TCDM lanes and realignment
are partitions laid out first, and ``nj_dma`` places their abstracts. Where a block is a
macro of its parent, the block's SDC gives the budgets at the ports it shares with the
parent, and the parent's layout times those paths again through the block's timing model.
The budget rule holds at every pin between ``nj_dma`` and a block and between two blocks.
The parent's own signals into the blocks leave its registers or one gate after registers
(its row FIFOs for the realignment and the lanes, the read engine's command FIFO and the
write engine's B FIFO present their heads from head registers, ``nj_dma_head_fifo``; the
read engine's source beats reach the realignment through a register slice,
``nj_skid_buffer``, the read slice): the blocks take them in at 500, and in at 600 a
register output that passes a gate of the parent (the lanes' ``dst_valid_i``) and the read
slice's valid (the realignment's ``axi_valid_i``). Those registers are on ``clk_i``, whose
tree in the layout reaches them 202 to 396 ps after the root at WC (block macros and the
parent's clock tree, below), so these paths start that late; the parent's layout times them
through the blocks' models. The ready chain, which answers a valid in the same cycle by the
interfaces, has its figures on both sides (the DMA rows of the table above). The
destination-ready select (the lanes' ``dst_ready_o`` register for a TCDM destination, the
ready flop of the write slice, ``nj_skid_buffer`` between the realignment and the write
engine, for an AXI destination) drives the realignment's ``out_ready_i``, in at 800; its
three readies are out by 1200, into the parent's realignment row FIFO (``row_ready_o``),
into the read slice (``axi_ready_o``) and straight into the lanes' ``src_ready_i``
(``tcdm_ready_o``; in at 1250), and the lanes' ``err_o``, from ``src_ready_i``, is out by
1500 into the parent's kill table. The chain ends at the slices and the parent's registers:
the write engine's beat ready, from its registers and the bridge's ``w_ready_o`` flag, ends
at the write slice, and the bridge's ``r_ready_i``, in at 1350, leaves the read slice's
ready flop and the read engine's AND with its command head registers. The split comes from
an insertion-delay screen of ``nj_dma`` synthesized flat, its blocks inside, at 250 ps on
every register clock pin (DMA chapter, layout partition): a receiver is in at its sender's
budget plus the parent's part there and at least 50 ps for the parent's wires between the
macros, a block's side is its own part there and at least 100 ps for its layout, rounded up.
With these budgets the realignment, the lanes and the front end screen clean at 250 ps and
the bridge is short at one endpoint, ``b_valid_o`` (insertion-delay screen, below); the four
blocks are laid out with them and close at both corners, and so does ``nj_dma``, whose layout
times the chain through the blocks' models (WC setup +499.1 ps through the lanes'
``src_ready_i`` into the kill table, +584.6 ps at the bridge's ``r_ready_i``; README, layout
table), so the budgets stay as they are.

Block macros and the parent's clock tree. A block's abstract is written by the flow's
``generate_abstract`` from the finished block layout with propagated clocks: its LEF, and
per corner OpenSTA's ``write_timing_model``, which times the block from its clock pin. Its
clock-to-output arcs include the block's own clock tree (insertion delay, clock-to-Q and the
path to the pin), its setup arcs are the internal setup less the insertion delay (negative
where the tree is longer than the input's path), its hold arcs the internal hold plus it,
and the clock pin carries the insertion delay itself as ``min_clock_tree_path`` and
``max_clock_tree_path`` (``nj_fpu`` routed: 162.0 to 198.6 ps at WC, 93.8 to 117.2 ps at
BC; from its layout's post-CTS database 203.9 to 248.4 ps at WC, the placement estimate of
the clock wires being pessimistic). With ideal clocks (synthesis, placement, ``make
synth``) OpenSTA takes that insertion delay out of the block's arcs ("macro clock tree
delay"), so the block is timed as if its registers were on the ideal clock; with propagated
clocks the arcs count in full from the clock's arrival at the block's pin.

The flow's clock tree synthesis (TritonCTS, ``clock_tree_synthesis`` in the flow's
``cts.tcl``) reads the same attribute. On a clock net with block and register sinks it
gives the blocks' pins a branch of their own, built first, and forks the registers' branch
from it behind one buffer; its latency balancer then adds delay buffers to the registers' branch
where the blocks' pins plus their ``max_clock_tree_path`` arrive later than the registers,
so that the blocks' registers and the parent's are clocked together. ``-no_insertion_delay``
(not used here) makes a block pin a sink like a register pin, its registers late by its
insertion delay. A clock net with one sink is left without buffers (``CTS-0041``). Measured
on a two-level experiment outside the repository (a block of 128 registers with 92 to 104 ps
of insertion delay in a parent of 128 registers, ASAP7, the flow's defaults): with the block
on the parent's clock net, its pin at 80 to 86 ps, its registers at 188 ps, the parent's at
89 to 186 ps; with ``-no_insertion_delay`` its pin at 110 to 127 ps, its registers at 224 to
231 ps, the parent's at 69 to 72 ps; with the block's model at 400 ps of insertion delay the
balancer inserted 13 delay buffers and the parent's registers moved to 236 ps and later; on
a clock port of its own, its pin at 0.5 ps (no buffer).

The two parents:

* ``nj_fpss`` clocks ``nj_fpu`` from the port ``clk_fpu_i`` (the FPU's clock gate is in the
  core complex), a net whose only sink is the block's clock pin: the pin is at the clock
  root and the FPU's registers lag the root by its own insertion delay, which its SDC's
  budgets already contain (they are from its pin). ``syn/pnr/nj_fpss/io_pins.tcl`` puts
  ``clk_fpu_i`` on the die edge above that pin and ``clk_i`` in the middle of the edge
  beside the registers; ``macro_place.tcl`` puts the FPU at the left edge of the core with
  its pinless edge against it (the macro placer had put it in a corner with 101 pins facing
  the die edge). ``NJ_BLOCK_CLOCK = root``.
* ``nj_dma`` clocks each of its four blocks from a port of its own: ``clk_front_i`` (the
  front end, ``u_front``), ``clk_cdc_i`` (the CDC bridge, ``u_cdc_bridge``),
  ``clk_tcdm_i`` (the TCDM lanes, ``u_tcdm``) and ``clk_realign_i`` (the realignment,
  ``u_realign``), each a net whose only sink is that block's clock pin; the CDC bridge's
  SoC clock pin is the only sink of ``soc_clk_i``. The pins are at the clock root and the
  blocks' registers lag it by their own insertion delay, which their SDCs' budgets
  contain. ``clk_evt_i`` clocks only the four event registers, whose outputs are the
  parent's own ports; ``clk_i`` clocks the parent's other registers, whose tree the flow
  builds as in any partition (202 to 396 ps from the root at WC in the layout, across the
  190 um between the blocks, while a register output's 500 ps budget assumes a register at
  the root, so no parent register on
  ``clk_i`` drives a port, and a parent register's path into a block pin starts that late;
  register slices before and after the realignment on the AXI side end the ready chain
  there). The four blocks' reset pins are on ``blk_rst_ni``, a net of their own, and
  ``rst_ni`` reaches only the parent's registers: on that late tree the reset's removal
  check at the parent's registers needs about 325 ps of delay on ``rst_ni`` (the
  layout's hold repair put about 650 ps of buffers on its trunk: removal +331.3 ps, recovery
  +716.8 ps at WC), which on a net shared with the blocks' reset pins (clocked at the root,
  their recovery due by 1,485 ps) the hold repair would put in front of the blocks too.
  ``syn/pnr/nj_dma/io_pins.tcl`` puts each block clock port, and ``soc_clk_i``, on the die
  edge nearest its block's clock pin, at the pin's coordinate along that edge; it is the
  flow's ``POST_MACRO_PLACE_TCL``, as the macro placer chooses the blocks' places and
  ``IO_CONSTRAINTS`` runs before it. ``clk_i``, ``clk_evt_i`` and the resets are left to
  the pin placer. ``NJ_BLOCK_CLOCK = root``. On a clock net shared with the parent's registers
  (the blocks balanced as above) the tree reaches the block pins 227 to 523 ps after
  ``clk_i``, which every block's budgets from its pin lack against the classes from
  the root.

The cluster's clock plan. Every partition's clock pin is balanced at the cluster's clock
root, ``nj_dma``'s six cluster-clock pins (``clk_i``, the four block clock ports and
``clk_evt_i``) included: the integrator ties all six to the one cluster clock
(``nj_cluster_body`` connects them to ``clk_i``), as the core complex does ``nj_fpss``'s
``clk_fpu_i`` (behind the FPU's clock gate), and ties ``nj_dma``'s ``blk_rst_ni`` to the
reset of its ``rst_ni`` (``sys_rst_n``). The partition budgets and the hold budgets (above)
are from that root at both corners, and ``syn/nj_cluster.sdc`` times the assembled cluster
with every register at the root (ideal clocks).

Budgets through a block macro. A block's SDC budgets its ports from its own clock pin, the
parent's SDC from the parent's clock root. For a signal from a block's port through the
parent's wires, buffers or logic to a port of the parent, the parent's port budget has to
cover the arrival of the clock at the block's pin (0 for a pin at the root, as both parents
have them), the block's own budget at its pin and the parent's part; into a block likewise.
A block port that is a port of the parent through nothing but the parent's wire (an input:
``nj_dma`` buffers its outputs only, ``BUFFER_PORTS_ARGS = -outputs``, as the flow's input
port buffers add 33 to 56 ps in front of a block pin that has its own input buffer) or its
wire and output port buffer therefore has the parent's class less 50 ps in the block's SDC:
a block's output reached ``nj_dma``'s port about 30 ps after the block's own budget in its
layouts (530 ps after the block pin against the 500 of the class), the lanes' grant input
10 ps of wire after it. ``nj_dma``'s ports of that kind: the front end's host and
peripheral requests and ``launch_stop_i`` in at 550, its host and peripheral responses,
peripheral readies, ``idle_o``, ``busy_o`` (``nj_dma``'s ``evt_busy_o``) and
``hart_irq_o`` out by 450; the lanes' ``tcdm_gnt_i`` in at 1550, ``tcdm_rsp_i`` in at
1750, ``tcdm_req_valid_o`` and ``tcdm_req_o`` out by 450; the CDC bridge's SoC-side ports
with delays of 800 each way against the parent's 750. Between a block and the parent's own
registers the parent's side is its own part, as in any partition: its registers lag the
root by its tree, so its signals into a block (in at 500 for a head register) lose that
tree and its paths from a block's output gain it. ``nj_fpss``:
``strm_wr_push_o`` and ``strm_wr_data_o`` are the FPU's result registers through wires and
buffers, which reach the FPU's pins at up to about 450 ps of its 500 (its model at the
least load, post-CTS; 366 to 384 ps routed), so they have a class of their own, out by 600
(the FPU's 500 and 100 for ``nj_fpss``), and the stream unit takes them at 600 (its FIFO
write; its worst path from them keeps +1,052.7 ps before placement with that delay, its
other paths unchanged; its layout was run with 500, so its routed design is to be timed
again with its new SDC).

``make pnr-screen`` of a parent synthesizes it with its blocks' abstracts from their layouts
in ``$(BUILD)/pnr/`` and times it with their timing models (``NJ_BLOCK_LIBS`` of its
``config.mk``, the WC views): the parent's registers get ``PNR_INS``, each block's clock pin
the latency ``NJ_BLOCK_CLOCK`` gives it plus the block's own insertion delay from its model
(``syn/part/sta.tcl``), so paths into, out of and through the blocks are timed.
``nj_fpss`` with the routed ``nj_fpu`` abstract at 250 ps (this release's RTL): no
violating endpoint; worst +20.5 ps
(``tcdm_req_o``, the FP LSU's request register), through the FPU +117.7 ps
(``strm_wr_reserve_o`` from the FPU's ``in_ready_o``) and +149.1 ps (``strm_wr_data_o``,
out by 600), into the FPU +605.6 ps (``in_fwd_mode_i``); with the FPU's pin at 250 ps like
a register pin (``NJ_BLOCK_CLOCK = sink``, the outcome of a shared clock net with
``-no_insertion_delay``) 76 endpoints fail, worst -132.3 ps (``strm_wr_reserve_o``) and
-100.9 ps (``strm_wr_data_o``).

Partial runs of the ``nj_fpss`` layout to clock tree synthesis (the flow's ``cts`` target with
``syn/pnr/nj_fpss/config.mk``, two cores, outside ``make pnr``; the flow's timing repair
after the clock tree included; timed on the post-CTS database with placement parasitics and
propagated clocks; slack in ps, clock arrival at the registers after the root, WC):

==========================================  ==========  =======  ========  =======  ===========
run                                         WC setup    WC hold  BC setup  BC hold  registers
==========================================  ==========  =======  ========  =======  ===========
core at 40 % (175 um), the macro placer's   -100.5      +49.4    +0.6      +16.4    204 to 447
choice (the FPU in a corner, mirrored),
the former RTL and SDC
core at 65 % (138 um), FPU at the left      -76.0       +54.5    +84.0     +1.0     138 to 369
edge, clock ports placed, the tool's
sink clusters (20 within 50 um)
same placement, clusters of 10 within       -42.3       +63.5    +84.0     +28.5    138 to 329
20 um
the configuration (as the previous row),    -39.9       +61.5    +116.1    +26.0    136 to 340
the routed FPU abstract, a new run
core at 72 % (131 um), otherwise as the     -130.5      -0.1     +54.3     +0.0     131 to 486
previous row
==========================================  ==========  =======  ========  =======  ===========

The first three used the FPU's abstract from its post-CTS database, the last two the routed
one; the denser core of the last made the clock tree longer (its worst endpoint the trace
port ``trace_fp_wb_o``), so the configuration stays at 65 %. On the second run's placement
other clusters gave -42.0 (20 within 25 um), -41.4 (30 within 30 um, buffers 40 um apart),
-66.4 (40 within 25 um, four buffer levels instead of five, larger leaves) and -67.2 (10
within 15 um, six levels). In the second to fourth runs the failing endpoints are the FP
LSU's ``tcdm_req_o`` and ``tcdm_req_valid_o``: register outputs due by 400 ps, whose
registers the tree reaches about 306 ps after the root (clock to output 110 ps, output
buffer 23 ps; the screen's 250 ps leaves them +20.5 ps). Paths through the FPU meet
(``strm_wr_reserve_o`` +1.6 ps, ``strm_wr_data_o`` +4.4 ps in the fourth run: the repair
stops at zero). The fourth run took 13 min 14 s and 0.76 GB. The clock wires' placement
estimate was 40 to 50 ps above the routed figures in the FPU's layout; the routed
``nj_fpss`` closes with ``tcdm_req_valid_o`` at WC +3.7 ps (README, layout table).

Insertion-delay screen (``make pnr-screen PART=<partition>``, outside CI, a few minutes): the
layouts showed that after clock-tree synthesis the clock reaches a partition's flops 170 to
205 ps after the clock root the port budgets refer to, so every output that leaves through
logic after its flop (a FIFO read mux, an AND over lanes, a valid computed from two
registers) loses that much of its 500 ps and fails, while inputs gain it. The screen runs the
flow's synthesis of the partition's layout configuration and times it with
``syn/part/sta.tcl`` at the slow corner with ``PNR_INS`` (250 ps) of clock latency on every
register's clock pin and ideal ports; a partition goes to layout only once it shows no
violating endpoint there (``nj_dma_cdc_bridge`` excepted, below). It reproduces the
failures of the layouts that failed on their outputs (``nj_dma_tcdm`` at 9010e86: 139
endpoints, ``src_data_o`` and ``xfer_done_o``).
Before their layouts every partition but ``nj_dma_cdc_bridge`` screened clean (worst
endpoint): ``nj_core`` +17.3 ps (``tcdm_req_valid_o``), ``nj_ctrl``
+77.0, ``nj_fpu`` +116.1, ``nj_dma_tcdm`` +74.4, ``nj_dma_front`` +50.9, ``nj_l1_icache``
+111.3, ``nj_axi_interconnect`` +82.5 ps, and ``nj_fpss`` +20.5 ps with the FPU's model
(above; flat with the FPU inside, before the FPU's layout, +6.7 ps). ``nj_dma_cdc_bridge``
has one violating endpoint, ``b_valid_o`` -3.5 ps (its flag flop through an inverter and
three buffers; DMA chapter, CDC bridge), and is laid out with it: its layout is the check
of its outputs. The fixes that got them there keep every cycle (the units' chapters):
registers loaded with the next value of an output, FIFO heads held in registers, ready
flops that drive only their port; the flag flops of the DMA bridge's CDC FIFOs add one
cycle to each crossing (DMA chapter, CDC bridge).

Found by these checks (slack before placement, so a layout that starts from it fails):

* ``nj_stream`` (-555 ps): the address generator advances on ``tcdm_gnt_i`` and
  ``lend_gnt_i`` through about 935 ps of logic into its counters, while the grant class
  leaves the master 400 ps (the crossbar's arbitration takes about 680 ps after the
  request register, 1,615 ps together without wires). The interfaces chapter has the grant
  only pop a request queue; the stream unit needs the same (advance on its own request
  register, pop on the grant).
* ``nj_core`` (-69 ps): the response's valid fanned out through a buffer tree into the LSU's
  input register enable and source select over 64 data bits and its outstanding count,
  about 270 ps after ``tcdm_rsp_i``, whose class leaves the master 200 ps. The LSU now
  takes the response by its own two-stage record of its grants (the port's fixed latency
  of two cycles), so ``tcdm_rsp_i.valid`` drives no logic (a checker compares the two):
  +19.3 ps before placement (worst path then ``caq_retire_cnt_i`` through the execute
  stall and the commit into the counters' carry chains, ``minstret`` and ``mcycleh``).
  The counters now register each cycle's update and apply it in the next cycle (reads
  return the counters with it applied; core chapter), so the commit ends in that register:
  +105.9 ps, the worst path now ``tcdm_gnt_i`` into the LSU's queue (the counters at
  +317 ps).
* ``nj_core`` with 250 ps of clock latency on its registers (the insertion-delay screen):
  -77.8 ps on 6 endpoints before the fix, every one an output through logic after its
  flop: ``fetch_req_o.valid`` (the park flag and the two fetch holds, and the park flag's
  fanout tree), ``status_o.parked`` (the same flop's fanout) and four of the TCDM byte
  enables (placed by ``addr[2]`` at the output). The valid is now a register loaded with
  its next value, the park flag shown in the status has a flop of its own, and the byte
  enables are placed at the push: no violation at 250 ps (worst ``tcdm_req_valid_o``,
  +17.3 ps of its 400 ps budget).
* ``nj_ctrl`` with 250 ps of clock latency: -42.0 ps on 2 endpoints, the AXI port's
  ``ar_ready`` and ``w_ready`` (``aw_ready`` +8.7 ps, the hart ports' ready +4.8 ps):
  register outputs, but the flops also drove the ports' logic and so a buffer tree. The
  ready flops now drive their ports only: no violation at 250 ps (worst ``mtime_o``,
  +77.0 ps).
* ``nj_debug``: ``dmi_pending_o`` (a cluster-clock signal) had been constrained on the SoC
  clock under the crossing bound (11 ps); now on the cluster clock.
* SoC-side outputs that read CDC FIFO storage (``nj_dma``'s write data, ``nj_debug``'s DMI
  response) had 100 ps under the crossing bound with the partition-to-partition output
  delay of 1900 (-128 ps in the DMA's CDC bridge); they are cluster pins and now have the
  cluster's 750.
* ``nj_power``: 1,530 ports for 578 cells; at 45 % the pin placer stops (``PPL-0024``,
  684 positions on a 72 um perimeter); sized for the ports at 7 %.


Not laid out: the core complex's own logic between its sub-units (clock gates, data-port
and stream port muxes, stream configuration demultiplexer, credit and retirement counts,
interrupt-line formation, performance events and hart status), and at the cluster level
``nj_tcdm_ctrl`` and ``nj_tcdm_ecc_report`` (inside ``nj_tcdm``), the two AXI CDC bridges,
the host gate, the peripheral demultiplexers, the narrow-master converter and the reset and
level synchronizers; their delays are in the budgets above (100 where a signal passes the
core complex's logic). The README gives the layouts that have been run.

Netlist smoke test: ``make pnr-smoke PART=<partition>`` puts the routed netlist of the
partition (or the netlist ``PNR_SMOKE_NETLIST`` names, e.g. the synthesized one), with the
platform's cell models and the SRAM macro models of ``rtl/tech/asap7_models``, in place of
its RTL in a unit bench that reaches the unit through its ports only, and leaves out the
checkers bound into it (``PNR_SMOKE_SKIP_<partition>``): ``tcdm_ports_sensor_node`` for
``nj_tcdm_bank`` (the TCDM bench with error injection through the injection registers and a
full write instead of the SRAM model's hook, and repairs seen at the bank's ``repair_o``; its
random phase injects double-bit errors only, whose rows are never queued for repair),
``tcdm_sensor_node`` for ``nj_tcdm_xbar``, ``axi_path_sensor_node`` for ``nj_axi_to_tcdm``
and ``nj_axi_interconnect``, ``fetch_sensor_node`` for ``nj_l0``, ``stream_ports_sensor_node``
for ``nj_stream``, ``power_ports`` for ``nj_power``, ``fpu_sensor_node`` for ``nj_fpu``,
``ctrl_sensor_node`` for ``nj_ctrl`` (its one hierarchical preset, of the ECC log's corrected
count, is left out under ``NJ_TB_PORTS_ONLY``), ``core_ports_sensor_node`` for ``nj_core``
(the core bench under ``NJ_TB_PORTS_ONLY``, without its debug-priority sequence),
``debug_ports`` for ``nj_debug``, ``l1_ports_sensor_node`` for ``nj_l1_icache`` (its own
bench: the fetch bench injects parity errors through the L1's SRAM models, which its netlist
does not contain) and ``dma_sensor_node`` for the DMA's four blocks. ``nj_fpss``
(``fpss_sensor_node``) and ``nj_dma`` (``dma_sensor_node``) hold their blocks as macros, so
their runs add the blocks' netlists beside theirs (``PNR_SMOKE_BLOCKS_<partition>``, each
block's routed netlist or ``PNR_SMOKE_NETLIST_<block>``). The verification chapter lists
what each run checked.

Boot and wake flow
------------------

1. After reset every hart is parked (its clock gated). ``BOOT_ADDR`` holds
   ``Cfg.BootAddrReset``. The Q-channel is in Q_EXIT or Q_STOPPED (above); host accesses
   pass once the SoC's controller has raised QREQn and QACCEPTn is high.
2. The host writes the program and its data into TCDM through ``s_axi`` (``nj_load``), and
   optionally ``BOOT_ADDR``.
3. The host writes the hart mask to ``WAKE`` (``nj_wake``): each parked hart in the mask
   starts fetching at ``BOOT_ADDR``; a hart already running gets its cluster-wake
   interrupt instead.
4. Each hart ends by writing its ``EOC`` register with a code. When every woken hart has
   done so, ``irq_eoc_o`` rises (if enabled in ``IRQ_ENABLE``); the host reads the results
   and clears the interrupt in ``IRQ_CLEAR`` (``nj_wait_irq``).

Address map
-----------

See :doc:`architecture`. From the host slave, addresses outside the 1 MiB window get
DECERR; from the cores, addresses outside the window go to ``m_axi``.

DMA engine
----------

The DMA engine (:doc:`dma`) masters ``d_axi_*`` and has its register window at cluster
offset ``0x8_1000``, reachable from the host through ``s_axi`` and from each hart through its
peripheral port. The SoC sees INCR bursts of the full bus width (``size`` = 6 at 512 bits,
4 at 128 bits) with beat-aligned addresses, never crossing a 4 KiB boundary, ID 0, up to
``Cfg.DmaMaxReads`` reads and ``Cfg.DmaMaxWrites`` writes outstanding; narrow first and last
beats of a write carry partial strobes. ``lock``, ``cache``, ``prot`` and ``qos`` are 0. The
memory behind ``d_axi_*`` must return R and B in order for one ID (AXI4 rules). A transfer's
AXI side must not address the cluster's own window (the launch refuses it).
