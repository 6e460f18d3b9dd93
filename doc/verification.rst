Verification environment
=========================

This chapter describes how the cluster is verified at the top level: the test bench around
``nj_cluster``, the C++ cluster model that gives expected values, the independent checks
(Spike, NumPy, SoftFloat), the kernel build and the test runner. Unit test benches
(``dv/unit/<bench>/``) and bound assertion checkers (``dv/assert/<unit>/``) follow the
conventions of the requirements and are listed per unit in the test plan.

Principles
----------

* Expected values never come from the design. They come from the C++ cluster model (written
  from the specification chapters), from Spike (an independent RISC-V instruction-set
  simulator), from NumPy (kernel results) and from Berkeley SoftFloat (FP arithmetic).
* The host side of every top-level test is C code calling the cluster's own C driver
  (``sw/``) unchanged. Only the driver's register-access layer has a test-bench back end.
* Every top-level test runs from random initial state (``+verilator+rand+reset+2``) on a
  fixed seed, with the AXI memory agents applying random backpressure on every channel; the
  host agent withholds its B and R readies at random in the traffic and random-program
  tests (``+host_bp``, host agent below).
* A check that cannot run fails. A test that depends on a unit that is not yet in the design
  fails and is listed in ``dv/tests/known_failures.txt`` (reported as ``XFAIL``) and in the
  known-issues chapter.

Layout
------

==========================  ==============================================================
path                        content
==========================  ==============================================================
``dv/tb/``                  ``tb_top`` (clocks, resets, ``nj_cluster``, interfaces),
                            the test-bench package, the environment, scoreboards, the
                            DPI glue in C (``dv/tb/dpi/``)
``dv/agents/``              AXI interface and agents (host, memory), interrupt monitor,
                            DMI agent, Q-channel agent (controller, SoC clock controller,
                            protocol monitor), covergroups; one class per file
``dv/model/``               C++ instruction-level cluster model, its DPI entry points and
                            the stand-alone model runner ``nj_model_run``
``dv/sw/``                  kernel start-up file, linker script, ``nj_custom.h``
                            (``.insn`` macros of the custom-1 instructions), kernel helpers
``dv/tests/cases/``         kernels, host programs and NumPy generators written by the
                            project (one folder per test)
``dv/tests/common/``        what several tests share: host-program steps, kernel headers,
                            the generators' module ``nj_gen.py``
``dv/tests/fixtures/``      files taken from elsewhere, unchanged: the riscv-tests ISA
                            suite (``riscv-tests/``, with its licence and ``SOURCE``)
``dv/tests/top.list``       top-level regression list: test, configuration, seed
``dv/tests/``               ``known_failures.txt``: expected failures of the regression, one
                            per line
``dv/run.py``               the test runner (called by the Makefile)
``build/dv/``               every build product and log of the top-level flow
==========================  ==============================================================

Test bench structure
--------------------

::

   host program (C, per test)            kernel (RV32IMAFD + custom-1, per test)
        |  nj_driver (sw/, unchanged)        |  loaded into TCDM by the host program
        |  nj_ral_dpi.c back end             |
        v  (host thread, mailbox)            v
   +------------------------------------------------------------------------------+
   | tb_top                                                                       |
   |   clk 500 MHz, soc_clk 400 MHz, rst_n, soc_rst_n                             |
   |   host AXI agent  ---- s_axi_* (64 b, ID 4) ---->  nj_cluster #(CfgSel)      |
   |   mem agent (narrow) <- m_axi_* (64 b, ID 8) ----                            |
   |   mem agent (DMA)    <- d_axi_* (DmaDataWidth) --                            |
   |   interrupt monitor  <- irq_eoc_o, irq_dma_o, irq_err_o                      |
   |   trace scoreboard   <- gen_hart[h].u_core_complex.trace_*  <--> C++ model   |
   |   memory scoreboard  (final TCDM contents, read over s_axi, against model)   |
   |   bank scoreboard    <- every nj_tcdm_bank (bound shadow memory)              |
   |   control interface  -> resets under traffic, irq_ext_i, cycle count          |
   |   covergroups: AXI channels, bursts, responses, backpressure, interrupts     |
   +------------------------------------------------------------------------------+

Clocks and resets
~~~~~~~~~~~~~~~~~

``tb_top`` drives ``clk_i`` at 500 MHz (period 2.0 ns) and ``soc_clk_i`` at 400 MHz
(period 2.5 ns) with an unrelated phase offset chosen from the seed, so the crossings see a
varying phase. ``rst_ni`` and ``soc_rst_ni`` start high and fall at 1 ps (every
asynchronously reset flop sees a falling edge, which clears its random initial state before
the first clock edge) and are released in their own domain after 20 cycles of each clock.
``rtc_i`` toggles at 1 MHz; ``+rtc_half_ps=<lo>`` and ``+rtc_half_ps_max=<hi>`` give each
half period in ps (drawn from ``[lo, hi]`` when ``hi`` > ``lo``), and the bench counts its
rising edges (``nj_tb_ctl_if.rtc_edges``, mailbox kind ``NJ_HOST_RTC_EDGES``).

The simulator applies an asynchronous reset only on an edge of the reset or of the clock. The
cluster's reset synchronizers start from random state, so their outputs may be low at time 0
and never fall; flops behind a closed clock gate (parked cores) would then keep random state
through reset. The core complex therefore opens every clock gate while its reset is
asserted, so those flops see clock edges during reset, as the ungated ones do. Every bound
checker enables its properties only after it has seen its reset asserted (one flag per reset
domain, a constant under ``FORMAL``); ``a_rst_seen`` fails if a reset is high at two clock
edges without having been seen low, so no checker stays silently off. The bench
holds ``test_mode_i`` low throughout, as an SoC does; ``mbist_en_i`` is held inactive and the
DMI inputs are driven by the DMI agent (idle unless a host program calls it). QREQn is
driven by the Q-channel agent (``nj_qch_agent``) when the host program calls
``nj_quiesce`` or ``nj_unquiesce``, and is high otherwise, through reset too (the cluster
leaves reset in ``Q_EXIT``); with ``+qch_reset_stopped`` it is low before and through
reset, as from a controller that resets into ``Q_STOPPED``, until the agent ends that
stop. The cluster clock ``clk_i`` is
the 500 MHz source through the SoC's clock gate, which the Q-channel agent closes in
``Q_STOPPED`` (the gate changes its enable only while the source is low, so the clock never
glitches); the agent, the cycle counter of the control interface and the watchdog run on
the source clock. The configuration is
chosen at build time by the macro ``NJ_CFG_SEL`` (0 edge_main, 1 sensor_node), passed to
``nj_cluster`` as ``.CfgSel(`NJ_CFG_SEL)``.

Host agent and the driver's DPI back end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host program is a C function ``int nj_host_main(const nj_host_env_t *env)`` compiled per
test into a shared object together with the unchanged driver sources (``sw/src/*.c``) and the
DPI back end of the register-access layer (``dv/tb/dpi/nj_ral_dpi.c``, which implements the
five functions of ``nj_ral_t``: ``read32``, ``write32``, ``read_block``, ``write_block``,
``wait_irq``). The host program opens the driver with ``nj_ral_dpi_init`` and
``nj_open_ral``. The simulation loads the shared object with ``dlopen`` at run time
(``+host=<file.so>``, entry ``nj_host_entry``), so one Verilator build per configuration
serves every test. The kernel image is passed as ``+image=<file>`` in the driver's image
format (``NJI1`` header, one section at TCDM offset 0).

Verilator cannot suspend C code inside an exported task, so the host program runs in its own
POSIX thread and time advances only on the SystemVerilog side:

1. A register access of the driver (``read32``/``write32``; blocks as 8-byte accesses where
   aligned, else 4, 2 or 1 bytes) or a wait for an interrupt (``wait_irq``, a timeout in
   cluster cycles) posts a request in a one-entry mailbox (mutex and condition variable,
   ``dv/tb/dpi/nj_host_harness.cc``) and blocks.
2. The host agent polls the mailbox every SoC clock cycle with the DPI import function
   ``nj_host_poll``. When it finds a request it runs the AXI transaction on ``s_axi_*``
   (single-beat INCR of the access size with the strobes of the addressed bytes, 4-bit ID
   chosen at random, random valid delays), or waits for the interrupt line, and completes
   it with ``nj_host_complete`` (read data and response). A write is reported to the model
   at its W handshake, so the model sees a wake before the design's hart commits anything.
3. The completion wakes the host thread, which continues to its next access. Only one access
   is in flight; the driver's ordering is therefore the AXI ordering. ``nj_host_complete``
   (and ``nj_host_start`` for the first access) returns only once the host thread has posted
   its next request or returned, so the host program never runs beside the simulation: the
   next request is found at the first poll after the completion, whatever the operating
   system's thread scheduling, and a run repeats exactly for a build and seed.
4. When ``nj_host_main`` returns, its return code and any ``nj_tb_fail`` reason are posted
   as a final request; the environment then runs its end-of-test checks and ends with
   ``TEST PASSED`` or ``TEST FAILED: <reason>``.

Bulk image loads (``nj_load``) use the register-access layer's ``write_burst``: the DPI back
end splits the image's 8-byte aligned part into INCR bursts of 64-bit beats (at most 256
beats, never across a 4 KiB boundary), one mailbox request each; the host agent drives the
burst with random gaps in ``wvalid`` and reports every beat to the model at its W
handshake. An unaligned head or tail goes through ``write_block``. The memory-mapped back end
writes the same range with a loop of word stores. ``host_load_64k`` measures both paths
(``PERF host_load_64k_single_cycles``, ``PERF host_load_64k_burst_cycles``). The host agent
also offers AXI burst reads of its own for the final-memory scoreboard.

Further mailbox requests reach the test bench itself through the control interface
``nj_tb_ctl_if``: ``NJ_HOST_RESET`` asserts both cluster resets at once for a number of SoC
cycles (each is released at an edge of its own clock; the model resets with the design,
see below), ``NJ_HOST_EXT_IRQ`` drives ``irq_ext_i`` (and the model's external lines), and
``NJ_HOST_NOW`` returns the cluster cycle count, with which host programs measure their own
accesses.

The host program reaches the test bench through a small harness API
(``dv/tb/dpi/nj_host_env.h``): the kernel image, the kernel's symbol addresses (a generated
header), the model's memory (for the model's value of a result), ``PERF`` reporting and the
failure reason. The same host program runs unchanged against the stand-alone model, where
the register-access layer is served by the model's control block and memory.

AXI memory agents
~~~~~~~~~~~~~~~~~

One agent class (``nj_axi_mem_agent``, settings in ``nj_axi_mem_cfg``) serves the narrow
master (``m_axi_*``, 64 bits, 8-bit ID, prefix ``axi_m``) and the DMA master (``d_axi_*``,
``Cfg.DmaDataWidth`` bits: 512 at edge_main, 128 at sensor_node, 4-bit ID, prefix
``axi_d``) through a parameterized interface; the DMA unit bench uses the same class. Each is
an AXI4 subordinate over a sparse byte memory. Its behaviour is selected per test by
plusargs (``plusargs.txt`` of the test, or a unit bench's ``tests.txt``):

=================================  ==========================================================
plusarg (prefix p)                 behaviour
=================================  ==========================================================
``+<p>_lat=<n>``                   least cycles from the address handshake to the first R
                                   beat or the B response (default 4)
``+<p>_lat_max=<n>``               latency drawn per burst from ``[lat, lat_max]``
``+<p>_bp=<percent>``              chance per cycle of ready low on AW, W and AR and of a gap
                                   in R and B valid (default 20); ``+<p>_bp_aw``, ``_bp_w``,
                                   ``_bp_b``, ``_bp_ar``, ``_bp_r`` per channel
``+<p>_zero_wait``                 every ready high, latency 0, no gaps: the first R beat
                                   follows the AR handshake by one cycle, B the last W beat
``+<p>_slverr=<lo>:<hi>[,...]``    every beat touching a range (hexadecimal byte addresses)
                                   answers SLVERR: an R beat individually, so the error can
                                   sit on the first, a middle or the last beat of a burst; a
                                   B response when any beat of the burst touches a range;
                                   such write beats are not stored
``+<p>_decerr=...``                likewise DECERR (DECERR wins where both apply)
``+<p>_max_out=<n>``               bursts accepted per direction (default 16)
``+<p>_reorder=<percent>``         chance that a ready R burst of an ID no older burst uses
                                   overtakes the older ones (AXI4 ordering per ID)
``+<p>_fill``                      bytes never written read ``fill_byte(addr)`` (a hash of
                                   the address) instead of 0
``+<p>_max_beats=<n>``             protocol check: no burst longer than n beats
``+<p>_full_size``                 protocol check: every burst of the bus width
=================================  ==========================================================

W beats are accepted before their AW (buffered up to 64 beats), as AXI4 allows. R bursts
return in acceptance order (unless reordered between IDs), B responses in W completion
order. Protocol checks, counted as errors that fail the test: payload stable and valid held
until ready on AW, W and AR; no 4 KiB crossing of INCR bursts; FIXED at most 16 beats, WRAP
of 2, 4, 8 or 16; size within the bus; ``wlast`` on the last beat only; write strobes only
on the byte lanes the beat addresses (for an unaligned first beat, not below the start
address); no outstanding burst at the end. The agent counts R and W beats and the cycles of
the first AR and AW handshakes and the last R and W beats for throughput figures.

Each memory agent is also a probe for the rest of the bench (``nj_axi_mem_probe``): per
burst address the SoC cycles of its last AR or AW handshake and of its answer (last R beat,
B), its open requests (ARs without their last R, AWs without their B), its words, and, from
the last ``ndmreset`` (the mark), the W beats with and without a strobe bit set and the
requests open at the mark. A host program queries it with mailbox kind
``NJ_HOST_MEM_QUERY`` and waits for an AR or AW handshake at an address with
``NJ_HOST_MEM_WAIT`` (items and memories in ``nj_host_env.h``). The two agents count the
same SoC clock, so their cycles compare directly.

DMA port at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~

The model gets the DMA agent's fill setting and error ranges at the start
(``nj_sb_dma_fill``, ``nj_sb_dma_err_range``), so it predicts which transfers fail. Host
reads of the DMA window are reported to the model at their R handshake
(``nj_sb_host_read``): a read of ``LAUNCH`` launches. At the end of the test every byte the
DMA wrote into the agent's memory is compared with the model's DMA-port memory
(``nj_sb_dma_ext_check``), and every byte the model wrote that the design did not is an
error (``nj_sb_dma_ext_final``). With ``+axi_d_perf`` the environment prints ``PERF
dma_bw_read_beats_per_soc_cycle <value>`` (R beats over the SoC cycles from the first AR
handshake to the last R beat), ``PERF dma_bw_write_beats_per_soc_cycle <value>`` (W beats
from the first AW to the last W beat) and the beat and cycle counts;
``+axi_d_perf_min_rd=<x>`` and ``+axi_d_perf_min_wr=<x>`` fail the test below x at
edge_main, the configuration the requirement states the target for.

The host agent itself applies random delays before valid (``+host_delay=<cycles>``) and random
``rready`` gaps during the final-memory bursts (10 %). With ``+host_bp=<percent>``
(``+host_bp_b``, ``+host_bp_r`` per channel, at most 90; default 0) it withholds ``bready`` and
``rready`` at random while an access waits for its B or R (a burst write for its B): low in
each cycle with that probability, drawn from the run's seeded random numbers. At 0 the readies
stay high and no random number is drawn, so the tests without the setting (every performance
test among them) keep their cycle counts. ``ext_traffic``, ``dma_copy``, ``dma_errors``,
``dma_regs_reset``, ``rnd_multi.*`` and ``reset_rerun.*`` run with 30 %, ``host_backpressure``
with 50 %. Mailbox
kind ``NJ_HOST_WRITE_AW_ONLY`` sends only the AW of a burst write and holds its W beats;
``NJ_HOST_WRITE_W_OWED`` later sends the beats the held write owes and waits for its B (a
write issued while one is held, or one still held at the end, fails the test); it and the
burst write ``NJ_HOST_WRITE_BURST`` take an optional ID.
``NJ_HOST_READ_BURST_NDM`` reads a burst with RREADY always 1 and has the bench write
``dmcontrol.ndmreset`` = 1 once a given number of R beats are taken, and 0 a given number of
SoC cycles later; ``NJ_HOST_READ_HOLD_NDM`` reads one word with RREADY low, writes the same
pulse a given number of SoC cycles after RVALID rises and raises RREADY after the write of
0; both return every beat's data and response. ``NJ_HOST_WRITE_RUN_NDM`` runs INCR writes
at consecutive addresses (IDs in turn, AWs back to back, a write's W beats once its AW is
presented) with the W beats or BREADY held; once the AW channel (W held) or the W channel
(BREADY held) has had no handshake for a given number of SoC cycles, it writes
``dmcontrol.ndmreset`` = 1 and, a given number of cluster cycles later, 0, releases the held
channel, takes every B (``+host_bp_b``) and matches it to the oldest open write of its ID,
polls ``dmstatus`` every 5 SoC cycles until ``ndmresetpending`` is 0, and returns each
write's BRESP, the handshakes before the pulse, the cycle of that poll and the host bridge
probe's record (below). ``NJ_HOST_ARG`` returns the text of ``+host_arg=<text>``, a run
option of the host program's own. ``NJ_HOST_RANDOM`` returns a number from the
run's seeded random generator, so a host program's own choices follow the seed, and
``NJ_HOST_NDM_SPAN`` the count of host accesses that spanned the start of an ``ndmreset``'s
reset sequence (section "Reset under traffic"). ``nj_host_port_check`` watches ``s_axi`` on
every SoC cycle, whichever task drives it: an R or B without an outstanding request of its
ID, RLAST off beat ``ARLEN`` + 1, a B before its write's last W beat, a presented RVALID or
BVALID withdrawn, or its payload changed while it waits, fails the test; its tables clear
only with the port's own reset. Every handshake of the host port that waited for its ready
is counted as ``axi_s.backpressure.<aw|w|ar|r|b>``: on AW, W and AR the cluster's host slave
withheld the ready, on R and B the agent. The slave's AW and AR readies are the flags of its
CDC FIFOs (8 entries), passed by its SoC-face drain (AXI chapter, ``nj_axi_sub_face_drain``),
whose gates at 36 open reads and 36 open writes one host access never reaches; its W ready
is the drain's one-beat W register's, high while the register is empty or its beat leaves
into the W FIFO. Outside an ``ndmreset``'s reset sequence (drain mode holds AW and AR),
with one host access in flight AW and AR never wait, and W waits when a burst's beats fill
the FIFO and the register while the banks initialize after a reset, which the first burst of
an image load right after reset does (one W handshake waits in most tests, two in
``reset_rerun.*`` and ``host_backpressure``, which load again right after their reset).
``+host_bp_require=<channels>`` (for example ``w,r,b``) prints these counts as ``PERF
host_backpressure_<channel>`` when the host program returns and fails the test if one of the
named channels never waited. With ``+host_valid_gap=<percent>`` it holds
a transaction's AW, W and AR valids (and each later W beat of a burst) low for 1, 2 to 7 or
8 to 15 cycles, rotating per channel, counts them as ``axi_s.valid_gap.<channel>.<class>``
and fails the test if a class of a channel was never applied; a write then reaches the
model at its W handshake, possibly before its AW, so the mode suits tests whose harts do not
read the words being written (``host_valid_gap``).

Interrupt monitor
~~~~~~~~~~~~~~~~~

The monitor samples ``irq_eoc_o``, ``irq_dma_o`` and ``irq_err_o`` every cluster cycle, counts
rising edges, serves the driver's interrupt waits, and flags an error interrupt the test did
not expect (``+expect_err_irq`` allows it).

DMI agent
~~~~~~~~~

``nj_dmi_agent`` (``dv/agents/dmi/``, interface ``nj_dmi_if`` on ``soc_clk_i``) is the
debugger's transport on the ``dmi_*`` ports of ``nj_cluster`` (debug chapter, "Debug Module
Interface"). The host program reaches it through the host mailbox with the test-bench calls
of ``dv/tb/dpi/nj_tb_dmi.h`` (``nj_tb_dmi_read``, ``nj_tb_dmi_write``; mailbox kinds
``NJ_HOST_DMI_READ`` and ``NJ_HOST_DMI_WRITE``), so the driver library ``sw/`` has no
test-bench code. Each access offers one request after a random delay of 0 to 2 SoC cycles
(``+dmi_delay=<n>``), holds address, op and data stable until ``dmi_req_ready_o``, then
takes the response with random ``dmi_rsp_ready_i`` gaps (20 percent, ``+dmi_rsp_bp=<n>``);
one request is outstanding at a time. A request not accepted or a response not returned
within 10000 SoC cycles is an agent error and fails the test. The covergroups
``cg_access`` (register address x op) and ``cg_command`` (command type, register class
CSR/GPR/FPR/none, ``aarsize``, read/write) sample every access; the same points are counted
as ``dmi.<register>.<op>`` and ``dmi.command.<class>.<r|w>`` in ``cover_counts.txt``.
Debugger sequences used by the tests (activate, halt and resume with the ``dmstatus``
handshake, Access Register reads and writes, ``cmderr`` W1C) are in
``dv/tb/host/nj_tb_dbg.h`` (host programs only).

Two further modes let a debugger's accesses overlap the debug module's work: a sequence of
two or three accesses back to back (``nj_tb_dmi_seq``, mailbox kind ``NJ_HOST_DMI_SEQ``):
each request is offered in the cycle after the previous one was accepted, without waiting
for its response, and the responses are taken in order, so an access can reach the debug
module while an abstract command it just started is busy (``cmderr`` 1); and a write issued
in the background after a delay (``nj_tb_dmi_post``, ``NJ_HOST_DMI_POST``), with which a
host program keeps host accesses in flight while an ``ndmreset`` takes effect. The point
``dmi.back_to_back`` counts the sequences.

Q-channel agent
~~~~~~~~~~~~~~~

``nj_qch_agent`` (``dv/agents/qch/``, interface ``nj_qch_if``; classes ``nj_qch_agent``,
``nj_qch_monitor``, ``nj_qch_cov``) plays the SoC's power controller and its clock
controller on the cluster's Q-channel, written from the power chapter and the AMBA Low
Power Interface Specification (Q-Channel interface). It serves ``nj_quiesce`` and
``nj_unquiesce`` (mailbox kind ``NJ_HOST_QCH``, ops 0 and 1): a request lowers QREQn at a SoC
clock edge in ``Q_RUN`` and waits for QACCEPTn low (accept) or QDENY high (denial; QREQn
rises and the agent waits for QDENY low). After an accept the clock controller stops the
cluster clock 1 to 4 cycles later; to leave ``Q_STOPPED`` it restarts the clock, lets 2 to 8
cycles pass and only then raises QREQn (``+qch_no_clock_stop`` keeps the clock running).
The clock stays stopped until the stop is ended, and at least ``+qch_min_stop=<cycles>``
cycles (default 0; each restart prints ``PERF qch_stopped_cycles``): for the QACTIVE of a
waiting access that is a few to a few tens of cycles; ``nj_quiesce`` followed at once by
``nj_unquiesce`` stops it for a cycle at most unless a minimum is given (``qch_deny_busy``
uses 64).
Op 2 requests a quiesce and, after an accept, waits for QACTIVE as the SoC's controller
would: on QACTIVE it restarts the clock and ends the stop, recording the cycles from the
accept to QACTIVE and any host-slave or DMI response that appeared between the accept and
QACTIVE.
Op 3 returns these observations (bit 0 QACTIVE seen, bit 1 stop ended, bit 2 a response
while stopped, bit 3 the clock was stopped, bits 63:32 cycles). Every accept prints
``PERF qch_accept_cycles``. At each reset of the cluster the agent resets with it: by
default QREQn stays high, the device leaves reset in ``Q_EXIT`` and the agent prints
``PERF qch_reset_exit_cycles`` (the release of the cluster's reset pin to QACCEPTn high).
With ``+qch_reset_stopped`` QREQn is low through reset and the device leaves it in
``Q_STOPPED``: the agent checks that state 4 to 8 cycles after the release, stops the
clock (``qch_reset_stopped`` keeps it stopped at least 200 cycles with
``+qch_min_stop=200``), and ends the stop on QACTIVE as for op 2
(``PERF qch_reset_stopped_exit_cycles``,
QREQn rising to QACCEPTn rising); op 3 then reports that stop. Op 4 returns QACTIVE's
level. Everything is timed on the source clock, so the agent works while the cluster clock
is stopped.

At every accept the agent asks both SoC memory agents (``nj_axi_mem_probe``) for their open
requests: QACCEPTn falling while one of them holds an accepted AR without its last R or an
AW without its B is an agent error (power chapter, quiet condition).

The monitor samples QREQn, QACCEPTn, QDENY and QACTIVE at every falling edge of the source
clock and checks the specification's rules, each violation an error that fails the test:
QACCEPTn low with QDENY high never occurs; QREQn falls only in ``Q_RUN`` and rises only in
``Q_STOPPED`` or ``Q_DENIED``; QACCEPTn falls only with QREQn and QDENY low and rises only
with QREQn high; QDENY rises only with QREQn low and QACCEPTn high and falls only with
QREQn high; QACCEPTn and QDENY are low while the cluster's reset is asserted (the device
leaves reset in ``Q_STOPPED`` or ``Q_EXIT``); QACCEPTn and QDENY do not change while
the cluster clock is stopped, and the clock is stopped only in ``Q_STOPPED``. The
covergroups sample request timing against activity (QACTIVE at the fall of QREQn and the
cycles since QACTIVE last changed, crossed with the outcome), the accept latency with and
without a clock stop, denials by activity or by the drain timeout (``QCH_TIMEOUT``, read
from the control block), exit and continue with what ended them (QACTIVE or the host) and
QACTIVE rising per channel state with the clock running or stopped, and the state the
device leaves reset in (``q.reset_exit``, ``q.reset_stopped``). The same points are
counted as ``q.<point>`` in ``cover_counts.txt`` (``q.accept``, ``q.deny_busy``,
``q.deny_timeout``, ``q.exit``, ``q.continue``, ``q.exit_on_qactive``,
``q.qactive_stopped``, ``q.qactive_clock_stopped`` among them). The agent replaces the
designer's minimal Q-channel driver of the test bench, with the same mailbox operations.

Wake-latency monitor
~~~~~~~~~~~~~~~~~~~~

``nj_tb_wake_mon`` (``dv/tb``, hart 0, enabled by ``+wake_mon``) starts counting in the first
cluster cycle in which an enabled interrupt is pending at the core complex (``irq &
irq_enable``) while the core clock-gate enable was low in the cycle before (clock-gated
WFI), and stops at the hart's next integer trace record (the interrupt's trap-vector
commit). It prints ``WAKE: hart 0 latency <n> cycles`` per wake and ``PERF
wake_latency_cycles <n>`` (the largest) at the end; ``+wake_latency_max=<n>`` fails the
test when a wake is slower or none was seen.

Interrupt source at the clock gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``nj_tb_irq_gate_src`` (``dv/tb``, hart 0, enabled by ``+irq_gate_src``) times hart 0's
external interrupt line to the cycle its core clock-gate enable falls, for the corner case
"an interrupt in the cycle the gate closes". The kernel (``irq_gate_close``) runs rounds of
a marker instruction (``xori x0, x0, 0x5a5``, seen in the commit trace), a fixed run of nops
and a ``wfi``, so the enable falls a fixed number of cycles after the marker. Two
calibration rounds measure that distance and the cycles from the pin to the interrupt at
the core complex; each following round drives the pin so that the interrupt reaches the
core complex at offset ``k`` from the enable's predicted fall, for ``k`` from
``+irq_gate_lo`` to ``+irq_gate_hi`` (-4 to +4), and checks that the offset was met, that
the interrupt is taken (its trap record within 200 cycles) and, where the gate closed, that
it closed in the calibrated cycle. It prints the wake latency (interrupt at the core complex
to the trap record) per offset as ``PERF irq_gate_wake_cycles_offset_<k>`` and counts
``power.gate_close_irq.offset_<k>``. The model is told of the line (``nj_sb_ext_irq``) and
checks each interrupt entry in lock step.

Halt-latency monitor
~~~~~~~~~~~~~~~~~~~~

``nj_tb_dbg_mon`` (``dv/tb``, one per hart, always on) counts the cluster cycles from a
hart's halt request (the debug module's register) to the hart reporting halted, prints each
halt and, at the end, ``PERF dbg_halt_latency_hart<h>_cycles`` (the largest).

Host bridge probe
~~~~~~~~~~~~~~~~~

``nj_tb_host_bridge_probe`` (``dv/tb``, always on) watches the SoC face of the host slave's
CDC bridge (``u_soc_face.u_host_bridge``: the drain's request and the bridge's response) and
the reset sequence's drain mode. At each rise of drain mode it keeps which of AW, W and AR
had valid without ready in the cycle before, and counts the rises; the host agent reads both
through the test-bench control interface (``NJ_HOST_WRITE_RUN_NDM``). It only records; no
expected value comes from it.

Scoreboards
~~~~~~~~~~~

Trace scoreboard, per hart ``h``, connected to
``u_cluster.u_body.gen_hart[h].u_core_complex.trace_int_o``, ``trace_int_wb_o``,
``trace_fp_issue_o`` and ``trace_fp_wb_o`` (types ``nj_trace_*`` of ``nj_pkg``). The model runs
in lock step with the design at commit granularity:

* Each integer commit record steps the model's hart by one instruction and compares PC,
  instruction word, trap, and the destination and its value (not the instruction word of
  an instruction access fault: the fetch chapter leaves the data of an error line
  undefined). A result written later
  (``rd_late``) is queued per destination register and compared with the oldest matching
  write-back record.
* Each FP instruction the model executes queues its expected FP issue record (the instruction
  word, after register staggering when repeated) and, where it writes an FP register, its
  expected write-back (register and 64-bit value, NaN-boxed for FP32). FP issue records are
  compared in FP issue order; FP write-back records are compared with the oldest expected
  write of the same register (different FPU units complete out of order).
* Values the model cannot know are taken from the design; the section "What the lock step
  takes from the design" below lists them all with their reasons.
* The model performs an integer store or AMO when the design commits it, a few cycles
  before the design's bank is written. A load (or an AMO's old value) from a TCDM word
  that another hart stored to within the last 64 commits of the cluster model may therefore
  see the older value in the design (a hart polling a flag, such as the start-up code's
  ``nj_bss_ready``): such a value is taken from the design and not compared. Data that
  harts exchange after the hardware barrier or a fence is compared as usual.
* Interrupts, see "Interrupts in lock step" below.
* At the end every queue must be empty.
* A trap record whose cause (the core's ``mcause``, sampled with the record) is an
  exception must match the model's exception cause.
* Debug following: the model does not model Debug Mode's halts, steps or halted state. A
  halt produces no trace record
  (the halt point is re-executed after the resume), so the model stays in step through
  halts, resumes and single steps without help. Values a debugger writes into a halted
  hart are passed to the model by the host program after the abstract command completed
  without ``cmderr`` (``nj_tb_model_gpr``, ``nj_tb_model_fpr``, ``nj_tb_model_pc`` for a
  ``dpc`` write; DPI ``nj_sb_dbg_gpr``, ``nj_sb_dbg_fpr``, ``nj_sb_dbg_pc``), so the
  instructions after the resume that use them are compared as usual. An ``ebreak`` that
  enters Debug Mode does not retire and has no record; the test moves ``dpc`` past it and
  the model follows. CSR writes the kernel depends on (``fcsr``, ``frm``, ``fflags``,
  ``mstatus``) are passed with ``nj_tb_model_csr`` (DPI ``nj_sb_dbg_csr``: the model's hart
  performs the same write as an M-mode ``csrrw``). The model also holds the core debug
  registers: ``dcsr`` (reset value, ``ebreakm``, ``stopcount`` and ``step`` writable, the
  other fields fixed as in the debug chapter's field table) and ``dscratch0`` take a
  followed debugger write (``nj_tb_model_csr``), and ``nj_tb_model_csr_check`` (the same
  mailbox request with bit 4 of the hart field set) hands the model a value the debugger
  read from ``dcsr``, ``dpc`` or ``dscratch0``, which it compares with its own: ``dcsr``
  but its ``cause`` field (written by the design's Debug Mode entry, which has no trace
  record), ``dpc`` against the PC at which the model's hart continues (the boot address for
  a parked hart), ``dscratch0`` once a write was followed (else the check is an error). A
  kernel cannot read these registers (illegal outside Debug Mode). With ``ebreakm`` set in
  the model an ``ebreak`` enters Debug Mode there (no trap, no retirement, ``cause`` 1), so a
  design that traps or commits at it is reported; ``step`` and ``stopcount`` are held for
  the comparison only (a step's halt has no trace record and ``mcycle`` is taken from the
  design). A halt that aborts an FREP loop is followed
  with ``nj_tb_model_halt`` (DPI ``nj_sb_dbg_halt``, once the hart reports halted): the FP
  instructions the abort discarded are exactly the expected FP issue records the design has
  not shown; they are dropped with their expected register writes, and each FP register
  whose writes were dropped takes the value of its last write the design showed (which the
  scoreboard compared), so the kernel's later use of the registers is compared as usual.
  The count of dropped instructions is returned to the host program, which checks it
  against the partial sums it reads.

The SystemVerilog side (``nj_trace_monitor``, one per hart) samples the registered trace
ports at the falling edge of ``clk_i`` and forwards each record to the C++ comparison
(``dv/model/nj_model_dpi.cc``, functions ``nj_sb_*``): within a cycle the integer
write-back first, then the integer commit, the FP issue and the FP write-back. FP issue
records are compared for FP opcodes (``LOAD-FP``, ``STORE-FP``, ``MADD`` to ``NMADD``,
``OP-FP``) only. For ``Cfg.Flen`` = 32 only the low 32 bits of FP write-backs are compared.
A record must be valid for exactly one ungated ``clk_i`` cycle.

Memory scoreboard: at the end of the test the host agent reads every run of TCDM words that
hold bytes the model has defined through the host slave with INCR bursts and compares every
defined byte with the model's value; an error response inside a run is an error. The TCDM
reads zero after its memory initialization (TCDM chapter), and the model starts from that
state, so every byte is defined except the destinations of failed or aborted DMA transfers
(their bytes are left open by the DMA chapter) and the words the model knows to be
uncorrectable (a host read of them answers SLVERR): the runs cover the whole TCDM but for
those words.
Every mismatching word is counted: the first 32 are printed with address, design and model
value (``MEM SB ERROR``), the rest are counted, and the closing line gives the number of
mismatching words and the first and last mismatching address; the count is part of the
failure reason. The memory mismatches are counted apart from the trace scoreboard's, so one
cannot hide the other behind a message limit.

Bank scoreboard (``dv/tb/nj_tcdm_bank_sb.sv``): a shadow memory bound into every TCDM bank
(``bind nj_tcdm_bank`` in ``tb_top``). It follows the bank's SRAM port: every write (a full
write in s1, a merge or AMO write-back in s3) stores its data word in the shadow row; every
checked read answered in s2 must return the shadow word when the row was written since time
0 (and the read is not uncorrectable). A write in the cycle of the s2 response lands after the
check. The shadow keeps its contents through a reset, as the SRAM does. So a stale or wrong
read of any master (core, stream, host) is caught where it leaves the bank, whatever later
accesses do to the row: the final-memory comparison reads the row again after the kernel and
the trace scoreboard sees only the values the cores consume, so neither catches a stale
read that no committed instruction depends on. Mismatches are counted and the first ten
printed (``TCDM BANK SB ERROR``); the count of checked reads is the cover count
``tcdm.bank_sb_reads``.

What the lock step takes from the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model runs at commit granularity and has no cycle time in lock step. Exactly these
values are taken from the design instead of being compared (the model adopts them, so the
instructions that use them are compared as usual); everything else a hart commits, every FP
issue and write-back and the final memory are compared with the model's own values.

* Counters and timer: ``mcycle``, ``cycle``, ``minstret``, ``instret`` (and their high
  halves), ``time`` and ``timeh``, loads of ``MTIME_LO``/``_HI``, and ``mip``: they count
  cycles, clock edges or retirements, or show pending lines, at the design's timing.
* Interrupt entry points: the design decides when an interrupt is taken; the model checks
  that it may be taken (next section).
* Control block loads at offsets ``0x200`` and above, except the scrubber's settings
  (``SCRUB_CTRL``, ``SCRUB_INTERVAL``, ``SCRUB_WAIT``) and the injection's bank and masks
  (``INJ_BANK``, ``INJ_DATA_LO``/``_HI``, ``INJ_CHECK``), which hold what software wrote and
  are compared: the barrier registers (arrivals of other harts), ``PERF_CTRL`` and the
  counter shadows (cycle counts), the ECC counts and log (``ECC_*``), ``SCRUB_SWEEPS``,
  ``SCRUB_REPAIRS`` and ``INJ_STATUS``. The ECC registers change when the design's bank
  reports an event, six cycles after the access, and software polls them; the scrubber's
  sweep is timed by the cycle step timer, which the lock step cannot advance. The model
  computes all of them itself (the stand-alone runs of ``ecc_inject_selftest``,
  ``ecc_inject_ctrl``, ``ecc_stream_prefetch``, ``ecc_scrub_repair``, ``ecc_fetch_bad_line``,
  ``ecc_fp_load_bad`` and ``mbist_march`` check them against the specification's values);
  in lock step they are not compared.
* The data of a load, LR or AMO that reads an uncorrectable word (a word the test bench
  poisoned has unknown bits; the error response itself, ``nj_memerr`` and the interrupt are
  compared), and of a core load the narrow master's memory answered with an error (the
  core chapter leaves it undefined).
* Reads of ``nj_memerr`` and ``nj_memerr_addr`` while an error the model has logged may not
  yet be in the design's log: the log is imprecise (the model logs at the commit of the
  load, store or AMO, the design when the error response arrives, tens of cycles later for
  a store on the external path), and software polls it. From the first such error until
  the design's ``nj_memerr`` shows the model's value, each read takes the design's value,
  which must be one of the states the model's log went through in that time (else a
  scoreboard error); from then on the reads are compared again. A clearing write ends the
  window (an error still on its way in the design at the clear would be logged after it
  there and not in the model; the tests wait for the log before they clear it).
* With several harts running: AMO and LR results and SC success (the banks order the harts'
  atomics), and loads of TCDM words another hart stored last or within the last 64 commits
  (polling loops), see "Atomics and data shared between harts".
* A core load of a word a write stream of the same hart wrote since its last ``fence`` (the
  ISA chapter leaves it unordered), and a read of a stream unit's ``STATUS`` register.
* DMA: the transfer ID a hart's ``LAUNCH`` read returns. The model checks the descriptor at
  the hart's commit and holds it until the design's ID arrives with the load's write-back
  (``Dma::bind_launch``); then it enqueues the transfer under that ID in ID order, so
  launches from several requesters at once take the design's arbitration order, and an
  ``ABORT`` by ID aborts the same transfer in model and design. A refusal (error ID) must
  have the model's cause, and an ID for a descriptor the model refuses is an error. A host
  launch (``nj_sb_host_read``, without the returned value) takes the model's next ID.
  ``LAST_ID``, ``NEXT_ID``, ``STATUS``, ``DONE_ID``, ``XFER_STATUS`` and ``IRQ_STATUS`` reads
  are taken from the design (their values depend on completion timing); the copies,
  failure causes (including cause 9) and destinations are the model's.
* The TCDM's contents are the model's, but the test bench's direct SRAM accesses are told
  to it: ``nj_sb_tcdm_poison`` for a word made uncorrectable through the SRAM model's
  ``inject_flip`` hook and for the MBIST driver's uncorrectable word. The MBIST driver's
  other writes (the March C- leaves zero code words; the single-error word at bank 1 row
  300 reads back corrected to zero) are not told; the stand-alone runner reproduces them
  from ``+nj_mbist``.

Interrupts in lock step
~~~~~~~~~~~~~~~~~~~~~~~

The model cannot know when the design's timer, external or local interrupts arrive (they
depend on ``mtime``, on the bench's lines and on the design's timing), so the design decides
*when* and the model checks *whether*:

1. The core reports an interrupt as a trap record for the instruction it displaced (not
   executed). Each trace record carries the core's ``mcause`` sampled in the record's cycle
   (``u_core.u_csr.mcause_q``, written at the edge that also registers the trap record).
2. A trap record with an interrupt cause makes the model take that interrupt before its next
   instruction, i.e. at the same instruction as the design (``Hart::take_interrupt_code``).
   The model first checks that its own state allows it: ``mstatus.MIE`` set, the cause
   enabled in ``mie``, no ``frep`` window open, and the interrupt pending where the model
   knows the source (``MSIP``, written by a hart's or the host's store to the control block;
   ``MEIP``, from the bench's ``NJ_HOST_EXT_IRQ``; the wake interrupt, ``WAKE_IRQ_STATUS``).
   It then checks the priority (core chapter: MEI, MSI, MTI, wake, DMA, bus error, FP
   idle): no source of higher priority may be enabled in ``mie`` and pending where the
   core sees it. A violation is a scoreboard error.
3. The model's trap entry (``mepc`` = the displaced instruction, ``mcause``, ``mstatus``
   MIE/MPIE) is then compared like any other state: the next commit must be at the model's
   vector, and the handler's reads of ``mcause`` and ``mepc`` and its ``mret`` are compared.
   An interrupt taken while the hart sleeps in WFI displaces the instruction after the WFI.
4. Reads of ``mip`` are taken from the design (volatile), as are ``mtime``.

Priority sources. The model knows four levels independently of the design
(``Hart::known_irq_levels``): ``MEIP`` (the bench's lines), ``MSIP`` (the control block's
register, written by a hart's store or the host), ``MTIP`` where ``mtimecmp`` is at or below
the model's ``mtime`` (which does not advance in lock step, so a set bit is certain and a
clear one is not: ``mtimecmp`` = 0 is pending) and the wake interrupt (``WAKE`` naming a
running hart, ``WAKE_IRQ_CLEAR``). Each changes in the model when its source does, some
cycles before the core's ``mip`` shows it (the line's synchronizer, the data port and the
peripheral port, the control block's registers, the core's ``mip`` register), and the
lock step has no cycle time. A known level therefore counts against a lower-priority take
only once the hart has read ``mip`` (the design's value) with that bit set after the model's
last change of the level; until the model changes it again the core has it pending, since
the design's clear follows the model's (``nj_model_dpi.cc``: a change count per bit, the
count at the ``mip`` read). The DMA (18), bus-error (17) and FP-idle (16) levels are known
only from the design (DMA completion timing is not modelled, the bus error is an imprecise
response and the FP subsystem's idle flag follows its pipeline): the design's take of one
of them stands for its level (it is accepted when enabled), and they never count against a
lower take (so the order among 16 to 18 is not checked by the model). ``irq_priority``
raises three sources in one window per round and checks the order (kernel log, host and
lock step): MEI over MSI over MTI, MSI over MTI over wake, MTI over wake over FP idle (the
last pair by the kernel's log only). The scoreboard's closing line counts per hart the takes
that had a lower-priority known source seen pending.

Cover counts ``trace.irq_taken.{msi,mti,mei,local}``, ``trace.irq_nested`` (an interrupt taken
inside another's handler) and ``trace.irq_in_wfi`` count what a run exercised.

Atomics and data shared between harts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With several harts running, the banks order the harts' accesses to a word in a way the
commit traces do not give. The model therefore follows the design where the order decides a
value: an AMO or LR returns the design's value (the model adopts it) and updates the model's
memory with the model's value (tests use commutative operations on contended words, so the
final memory is independent of the order); an SC writes in the model when the design's
write-back reports success; and a load of a TCDM word that another hart stored last takes the
design's value (polling loops). The final-memory and bank scoreboards still compare every
word. With one hart running nothing is taken from the design.

Reset under traffic
~~~~~~~~~~~~~~~~~~~

``NJ_HOST_RESET`` asserts ``rst_ni`` and ``soc_rst_ni`` together, asynchronously, in the
middle of whatever the harts, the narrow master and the memory agents are doing; each reset is
released at an edge of its own clock, and the host agent then waits for the synchronizers.
The memory agents and the trace monitors drop their state while reset is low. The model resets
its harts, control block and DMA engine and keeps the TCDM contents
(``Cluster::reset_keep_memory``); the scoreboard drops every pending comparison but keeps the
errors found so far. The host program then reopens the driver, reloads the image and reruns
the kernel, which must pass.

The debug module's ``ndmreset`` resets the cluster but not its reset pins: the bench
watches the cluster's system resets (``sys_rst_n``, ``soc_sys_rst_n``). When the system
reset asserts with the pins released, the model resets its harts, control block and DMA
engine (memory kept, ``nj_sb_reset``), the trace and interrupt monitors drop their state
(their interfaces take the system reset). The host agent keeps its access in flight: the
cluster owes it every answer (AXI chapter, ``nj_axi_sub_face_drain``), a request presented
during the reset sequence waits for its ready, and a missing answer is a time-out error.
Accesses presented before the sequence began (the drain mode's rise) and answered after it
are counted as ``env.ndmreset_host_spanned`` (mailbox kind ``NJ_HOST_NDM_SPAN``;
``dbg_ndmreset`` accepts SLVERR for them only). The narrow and DMA memory agents are the
SoC's and take only the SoC power-on reset: they keep every request they accepted before the
``ndmreset`` and answer it after their latency, as an SoC does; the environment marks their
records at the assertion.

Three tests put ``ndmreset`` pulses under single host accesses, one test per rule of the host
slave's drain (test plan, top-level tests; measured figures: README, results):
``ndm_host_rburst`` under 256-beat reads taken with RREADY high (``NJ_HOST_READ_BURST_NDM``),
``ndm_host_rwait`` under R beats presented while RREADY is low (``NJ_HOST_READ_HOLD_NDM``)
and ``ndm_host_wowed`` under writes whose AW was accepted with the W beats owed
(``NJ_HOST_WRITE_AW_ONLY``, the beats sent after the pulse with ``NJ_HOST_WRITE_W_OWED``);
``nj_host_port_check`` watches the port throughout. Run on the RTL of ``476956a``, which has
no ``nj_axi_sub_face_drain`` (its host slave's SoC face holds its valids and readies at 0 in
drain mode), with the current ``dv/``, each fails at both configurations:
``ndm_host_rburst`` gets 18 of its 256 beats and then none for 20,000 SoC cycles at
edge_main (pulse after k = 11 beats), 14 of 256 at sensor_node (k = 6); in
``ndm_host_rwait`` RVALID is withdrawn 12 SoC cycles after it rose at edge_main (d = 3) and
9 at sensor_node (d = 2), and no beat comes after RREADY rises; in ``ndm_host_wowed`` the B
of ID 3 never comes and A + 4 KiB holds D1 at edge_main, and at sensor_node the host
bridge's checker fires ``a_w_len``.

``ndm_host_full`` puts the pulse (``dmcontrol`` = 0x3, 20 cluster cycles later 0x1) under a
full host path, where the host slave's drain presents to the host bridge what the bridge
cannot take when drain mode begins (``NJ_HOST_WRITE_RUN_NDM``, 200 quiet SoC cycles, B
backpressure 30 %): 40 single-beat writes with every W beat held leave an AW presented at
the bridge's full AW FIFO; 32 writes of 8 beats with BREADY held fill the B path and then
the W path, and leave a beat of the drain's W register, owed to an accepted AW, presented at
the full W FIFO. The test fails ("scenario not reached") unless the host bridge probe saw
that AW (first phase) or W (second phase) when drain mode rose. Then every write must get
one B, OKAY or SLVERR, the words of OKAY writes hold their data, those of SLVERR writes
their data or their old content, the guard words after each phase's words are unchanged,
``ndmresetpending`` is 0 within 1,000 cluster cycles of the write of 1, and a plain write
and read work after both phases; the phases' words are written again with known data for
the final-memory scoreboard (the model saw the dropped beats at their W handshakes). Every
bound checker stays on, the host bridge checker's subordinate face among them;
``+host_arg=a`` or ``b`` runs one phase.

The CDC bridge checker's rules across the reset sequence, its reset rule and its drain
rule, are those of the AXI chapter's checker list (``nj_axi_cdc_bridge_checker``), and two
tests reach their edges. In ``ndm_host_wowed`` the host slave's SoC side is released first
and its drain may pass an AW before the cluster side's release; the checker checks that
face at once, and a check held in reset until both sides are released misses that AW and
then fails its B (``a_b_known``, sensor_node seed 192). In ``ndm_host_full`` the drain
withdraws, when drain mode begins, the AW (first phase) and the W beat (second phase) it had
presented to the full host bridge; with the host bridge checker's ``src_drain_i`` tied to 0
the test stops on ``u_host_bridge_checker.u_src.a_aw_stable`` ("AXI: AW dropped or changed
before ready") at 3,159 cluster cycles at edge_main (seed 195) and 3,204 at sensor_node
(196), and with ``+host_arg=b`` on ``a_w_stable`` at 3,751 and 3,791.

Covergroups
~~~~~~~~~~~

Built with Verilator's ``--coverage-user``. Covergroups (``nj_axi_cov``) sample on the AXI
handshakes of each port (burst type, length classes, size, response, cycles of backpressure
before a handshake per channel, outstanding-burst classes, bursts ending at a 4 KiB boundary);
the interrupt monitor counts each line's rising and falling edges; the trace scoreboard counts
out-of-order FP write-backs, late integer write-backs, interrupts and stream accesses.
Verilator computes plain crosses but ``get_coverage()`` returns 0, so the environment dumps
the hit count of every cover point at the end of the test into ``cover_counts.txt`` in the
run folder (Verilator writes ``coverage.dat`` beside it; each unit-bench test writes
``build/unit/<bench>/cov/<test>.dat``). ``make coverage`` (section "Coverage" below)
reports each cover point of the test plan under its plan name.

C++ cluster model
-----------------

``dv/model`` is an instruction-level model of the cluster written from the specification
chapters (ISA extensions, stream units, registers). It holds:

* harts with RV32IMAFD, Zicsr and M-mode traps (``mstatus``, ``mie``, ``mip``, ``mtvec``,
  ``mepc``, ``mcause``, ``mtval``, ``mscratch``, ``mcycle``, ``minstret``), WFI, and the
  project's stream extension (custom-1 stream configuration reads and writes, the stream
  semantics enable CSR, affine address generation over up to four dimensions, element repeat,
  read and write streams mapped on ``ft0`` .. ``ft<NumStreams-1>``); ``frep.o`` and
  ``frep.i`` with register staggering (the body executes its first pass as it arrives and
  the remaining repetitions after its last instruction, each repetition producing FP issue
  records with the staggered words the design must show in the same order; repetition
  counts of 33 bits; an illegal instruction in the body ends it with ``CAUSE`` 5); the
  2xFP32 SIMD instructions of custom-2 and custom-3 (lane-wise SoftFloat, flags of both
  lanes OR-ed, pack and horizontal sum); the abort by a consumed stream error (the
  consuming instruction does not execute, the repetition stops, the streams are flushed,
  ``nj_fpstat`` = ``ABORTED`` with ``CAUSE`` 2) on TCDM words the kernel made
  uncorrectable through the TCDM's error-injection registers, which the model follows;
  the FP load-error abort (FP subsystem chapter, FP LSU and Abort): an FP load of an
  uncorrectable word writes nothing and raises the FP subsystem's sticky bus error (``mip``
  bit 17, as do an FP store's partial write of an uncorrectable word, a stream write's
  error response and a scatter error element; a write of ``nj_fpstat`` with bit 1 = 0
  clears it); the first later FP instruction that reads or writes the load's destination
  (stream registers under stream semantics excluded) cannot issue before the abort, so it
  and every FP instruction after it are discarded (no issue record, no effect) until the
  abort's window ends at a ``fence`` or ``wfi`` (which wait for the FP subsystem) or at an
  FP instruction with an integer result (an FP CSR access, compare, class, move or
  conversion to integer), which executes after the abort; the abort itself (``nj_fpstat`` =
  ``ABORTED`` with ``CAUSE`` 3, loop discarded, streams flushed) takes effect at that first
  user or at the window's end. Independent FP instructions between the load and its first
  user execute: the design issues them before the abort, three cycles after the load's
  grant, unless they wait in S0 longer than that (a timing the model does not follow);
  a discarded instruction with an integer result (one queued behind the user without a
  ``fence``) is not modelled;
  instruction fetch from the TCDM (fetch chapter, errors): each TCDM line a hart executes
  from is refilled once after its last ``fence.i`` (or reset), together with the next line
  in the same 4 KiB page (the next-line prefetch); a refill is a checked read of the line's
  four words with master class 4 (instruction fetch), logged and counted like any other and
  setting ``IRQ_STATUS.err``, never ``nj_memerr``. A refill that finds an uncorrectable
  word makes an error line: executing any word of it raises the instruction access fault
  (cause 1, ``mtval`` = PC), fetching it alone (a prefetch, a branch over it) does not. The
  lines stay until the next ``fence.i``, so code changed without one keeps its old error
  state, as the ISA requires a ``fence.i`` there;
  error responses to the core's own data accesses (core chapter, data port): an access to
  an error range of the narrow master's memory (the agent's ranges, told to the model) or
  to an unmapped offset of the peripheral port answers with an error; a load writes
  undefined data, a store writes nothing; ``nj_memerr`` logs ``VALID`` with ``SOURCE`` 2
  (external path) or 1 (peripheral port), ``STORE`` and ``nj_memerr_addr``, a further error
  adds ``OVERFLOW``, and ``VALID`` is ``mip`` bit 17 (taken as the bus-error interrupt in
  stand-alone runs);
  and the ordering rule of streams against the core's own
  loads: a core load of a word a write stream wrote since the hart's last ``fence`` is not
  ordered, so its value is taken from the design in lock step;
* the TCDM (``nj_memory.cc``, ``nj_tcdm_rel.cc``) as its stored code words: the data bits
  and, for a word whose check bits are not its data's, the SECDED syndrome, decoded as the
  TCDM chapter's Hsiao decoder does (a column of ``H``: one corrected bit; anything else:
  uncorrectable, the stored bits returned). Zero after the memory initialization.
  LR/SC reservations per hart, AMOs. Every checked read (core and FP loads, LR, SC, AMO,
  partial writes, stream elements, the DMA's TCDM-to-AXI reads, host reads, sweep reads)
  counts its corrected and uncorrectable words with its master class; a read that does not
  write the word back repairs a corrected word at once (``SCRUB_REPAIRS``), a merging
  write writes it back corrected. The ECC log follows the registers chapter (first and last
  entry with address, syndrome, source and bank; ``multiple``; ``overflow`` when a third
  error replaces a last entry that differs from the first; saturating counts; independent
  clears; ``IRQ_STATUS.err``). Error injection: ``INJ_BANK``, the masks read at the write,
  ``arm`` winning over ``disarm``, ``INJ_STATUS``; the next master write to the bank (full,
  or the write-back of a partial write, successful SC or AMO) stores its code word XOR the
  mask (data XOR the data mask, syndrome ``encode(data mask) XOR check mask``). The
  scrubber: ``SCRUB_CTRL``, ``SCRUB_INTERVAL`` (0 counts as 1), ``SCRUB_WAIT``, one sweep
  step of every bank per interval (stand-alone: one cycle per model step, the timer
  restarting at the enable), ``SCRUB_SWEEPS`` at each wrap of the row pointer, sweep
  errors with class 5. A read stream flushed with elements in flight reads (and checks)
  the ``StreamFifoDepth + 1`` elements it had prefetched (FIFO full), which is how an
  uncorrectable prefetched word is logged without a fault. Not modelled: event timing,
  the one-entry repair queue dropping rows, two banks reporting in one cycle (``overflow``),
  claims under load, the exact number of instruction refills (the L0 and L1 replace and
  refetch lines, and their prefetches run further ahead than the model's one line; the
  counts and the log are taken from the design in lock step); the MBIST port is modelled
  by its result only (the stand-alone runner
  reproduces the bench's ``+nj_mbist`` driver: zero code words, then the two raw words of
  row 300);
* the control block's behaviour: ``BOOT_ADDR``, wake, hart status, EOC with codes and the EOC
  interrupt, MSIP, ``mtime``/``mtimecmp``, the hardware barrier, the performance-counter
  registers (the ECC counters are the model's, the others values supplied by the design)
  and the TCDM's registers above;
* the DMA engine's behaviour (DMA chapter, ``dv/model/nj_dma.cc``): the nine staging sets,
  the launch checks in their priority order with the error IDs, sequence numbers and their
  wrap, the queue, 3-D copies between the TCDM and the model's own memory behind the DMA
  port (fill pattern and error ranges of the test bench's agent), failure causes (the first
  error beat in row order, which is the order of the design's single-ID bursts), abort,
  ``XFER_STATUS``, ``DONE_ID``, ``STATUS``, per-set ``IRQ_STATUS`` with the hart interrupt
  (``mip`` bit 18) and the host's DMA and error interrupts. Timing is not modelled: launched
  transfers wait in the model's queue and execute, in launch order, when their completion
  can be observed (a read of a status register, an interrupt query, a launch into a full
  queue, a host interrupt wait, the end of the test). A program that reads a destination
  before it has observed the completion reads undefined data by the ordering rules, so the
  model is exact for every legal program. Destinations of failed and aborted transfers, and
  of an aborted transfer the model had already completed (the design may still have been
  running it), become undefined bytes that the memory comparison skips; copies of undefined
  bytes stay undefined. A TCDM-to-AXI transfer checks the TCDM words its rows read (class
  2) and fails with cause 9 at an uncorrectable one, in row order with the AXI errors (a
  row's reads before its write burst's response); an AXI-to-TCDM row writes whole words as
  full writes (healing an uncorrectable word) and its edge words as partial writes. In lock
  step a hart's launch takes the design's transfer ID (see "What the lock step takes from
  the design");
* FP arithmetic in IEEE 754 in all five rounding modes with all five flags through Berkeley
  SoftFloat 3 with its RISC-V specialization (canonical NaN, RISC-V ``fmin``/``fmax`` and
  saturating conversions), linked from the library shipped inside the PyPI package ``spike``
  (Spike's own build of SoftFloat, ``libriscv.so`` with ``softfloat.h``). NaN-boxing of
  FP32 values, the dynamic rounding mode and the rounding-mode legality are written in the
  model.

The model runs in two ways: in lock step under the trace scoreboard (DPI, ``nj_model_*``
functions), and stand-alone (``nj_model_run``), where the harts run round-robin one
instruction at a time and the host program talks to the model's control block directly. The
stand-alone run is how kernels and host programs are debugged before the RTL exists.

DMA unit bench
--------------

``dv/unit/dma`` (edge_main) and ``dv/unit/dma_sensor_node`` (same sources, ``NJ_CFG_SEL=1``)
test ``nj_dma`` alone, written from the DMA chapter by someone other than its designer:

* the host port (single-beat AXI accesses, one at a time) and every hart's peripheral port
  are driven by bench tasks; responses without a request are errors;
* ``nj_dma_tb_tcdm`` serves the ``Cfg.DmaLanes`` TCDM lanes: grant per lane and cycle with
  ``+tcdm_gnt=<percent>`` and occasional stalls of up to 20 cycles (``+tcdm_stall``), so
  lanes see different contention; responses exactly two cycles after the grant; words past
  the TCDM and words marked uncorrectable answer ``err``; it checks that a request stays
  stable until granted, no atomic operation, no write without byte enables;
* the SoC-side manager is served by the project's AXI memory agent with its fill pattern;
* the reference model ``nj_dma_tb_ref`` (SystemVerilog, independent of the C++ model and of
  the RTL) gives the launch result (refusal cause in priority order), the failure cause and
  the memories after each transfer;
* a batch launches descriptors in order or concurrently from every port and checks: error
  IDs, transfer IDs contiguous without duplicates, ``LAST_ID``, ``NEXT_ID``, the cause in
  ``XFER_STATUS``, ``DONE_ID``, ``STATUS``, per-set ``IRQ_STATUS`` and ``hart_irq_o``,
  ``evt_done_o`` and ``evt_err_o`` pulses against the transfers, ``evt_rd_beats_o`` and
  ``evt_wr_beats_o`` against the agent's R and W beats, ``idle_o``, and every byte of the
  TCDM and of the AXI memory (a byte written outside every transfer is an error). A batch
  never reads what an earlier transfer of the same batch writes.

Tests (``+test=``): ``align`` (every source and destination offset modulo the bus width,
every length residue for each), ``cross4k``, ``shapes`` (random 2-D and 3-D, negative and
zero strides, overlapping rows), ``queue`` (all ports at once, ``launch_stop_i``, in-flight
bound, interrupt enables and clear), ``idwrap`` (more than 2^16 launches), ``baddesc``
(every refusal cause and their priority; nothing accessed; at sensor_node the sets of the
absent harts 2 to 7 read 0 after writes and refuse a launch as zero length), ``errors``
(SLVERR and DECERR on
R and B at the first, a middle and the last beat of a burst; uncorrectable TCDM words at the
first, a middle and the last word), ``abort`` (running, queued, completed and unknown IDs),
``reset`` (both resets under traffic, every staging register's reset value; below),
``contention`` (low TCDM grant rates), ``perf`` (zero-wait memory: launch latency, read and
write beats per SoC cycle, PERF lines), ``overlap``, ``abort_ids`` and ``random``.

``reset`` asserts both resets three times while transfers of both directions run (AXI bursts
and TCDM requests outstanding); the round fails if no transfer is running or hart 0's
interrupt level is low when the reset comes. Before each reset the staging registers are
moved off their reset values: a transfer launched from every present set completes with
``IRQ_ENABLE`` random and not zero, those of a third of the sets into an SLVERR range (B
error, cause 7, ``IRQ_STATUS.err``), which sets ``IRQ_STATUS``, ``LAST_ID`` and
``hart_irq_o``; random values other than the reset values go into every writable word of all
nine sets (the descriptor words and ``IRQ_ENABLE``; the read-only words are written too and
must not change) and are read back, a present set holding them within its field widths and
an absent set reading 0; and the sets the running transfers were launched from are written
again through their own ports once their launch reads have returned, and read back.
``reset_dut`` checks that ``hart_irq_o`` is low while reset is held. ``check_reset_state``,
run at power-on and after each reset, checks ``idle_o`` high, ``hart_irq_o`` low,
``NEXT_ID``, ``DONE_ID``, ``STATUS``, ``INFO`` and ``DATA_WIDTH``, every register but
``LAUNCH`` (a read launches) of all nine staging sets, a present set against the register
map's reset values (``REPS1`` and ``REPS2`` 1, every other register 0) and an absent set
against 0, and all 16 ``XFER_STATUS`` entries against 0; then a new batch runs normally. The
other tests' power-on check reads what it read before (``REPS1``, ``REPS2`` and
``IRQ_STATUS`` of sets 0, 4 and 8 and ``XFER_STATUS[0]`` besides the global registers), so
their cycles and random sequences stay as they were. Planted bugs (scratch edits, reverted):
``stage_q <= '0;`` dropped from the reset of ``nj_dma_stage`` (``SRC``, ``DST``, ``LEN`` and
the four strides of every present set not reset) fails ``reset`` at both configurations (252
errors at edge_main, 84 at sensor_node), first at the power-on check from the random initial
state (``set 0 SRC 0x7ef6e1cc after reset, expected 0x00000000``, cycle 89) and, with zero
initial state, after the first reset under traffic (cycle 4395); ``irq_enable_q``,
``irq_status_q`` or ``last_id_q`` left out of the reset fails it at edge_main with random
and with zero initial state (set 0's ``IRQ_ENABLE`` 3, ``IRQ_STATUS`` 3 or ``LAST_ID`` 10
after the reset); ``hart_irq_q`` left out of it is seen only by the check while reset is
held (``hart_irq_o 0xed while reset is asserted``), the level being 0 one cycle after the
release. The first of these is the mutation table's row ``m50`` (section "Mutation
testing").

``overlap`` launches a transfer whose source overlaps the destination of the transfer
launched just before it, in both directions, with the source starting before, inside or
after the earlier destination. The DMA chapter's ordering rules decide what is checked:
"transfer *n+1* may read its source before the writes of transfer *n* ... are performed",
so back to back every copied byte must be the source byte's value before or after transfer
*n* (the bench prints how many of each it saw: the design read all 599 overlapping bytes
at edge_main and 148 at sensor_node after transfer *n* wrote them); launched after
transfer *n* reads as done, the chapter's guarantee ("every TCDM write has been performed",
"every AXI write has received its B response") is checked in the memories in the cycle of
the done event, and transfer *n+1* must copy exactly what *n* wrote ("sequential semantics
only for transfers launched after the earlier one is done"). ``abort_ids`` runs a long
transfer behind a slow memory, then launches from six hart ports and the host at once (two
each from both harts and the host at sensor_node), and aborts two of the queued transfers,
chosen at random, by the IDs their launch reads returned, from random ports: the reference
knows each transfer by that ID, so exactly those two must fail with cause 10 and never
write, and every other transfer must complete with its exact destination. Planted bugs
(scratch edits, reverted): ``nj_dma_tcdm`` reporting a transfer's TCDM side done when any
lane instead of every lane returned its end token fails ``overlap`` at both configurations
(bytes of the transfer not written at its done event); ``nj_dma_cpl`` matching an ABORT
against the next ID's tag and sequence number fails ``abort_ids`` (and ``abort``) at both
configurations (the target completes, the transfer after it fails with cause 10). The
designer's bound checkers (``dv/assert/dma``) are added to the bench's file
lists when they exist.

Host slave SoC-face drain unit bench
------------------------------------

``dv/unit/axi_sub_face_drain`` tests ``nj_axi_sub_face_drain`` alone, written from its
specification (its header, the AXI chapter's ``nj_axi_sub_face_drain``) by someone other
than its designer:

* the SoC's manager (``nj_sub_drain_tb_mgr``) makes INCR bursts of 1 to 256 64-bit beats
  with random IDs of ``IdWidth`` bits, presents AW, W and AR with random gaps, at times a W
  burst before its AW, and withholds B and R ready at random. Each burst owns an address
  region while it is open, so every OKAY R beat is compared with the manager's memory;
  the words of a write answered other than OKAY, or cut by a power-on reset, are unknown
  until written again;
* the bridge model (``nj_sub_drain_tb_sub``) plays the host slave's CDC bridge and the
  cluster behind it: an in-order subordinate with a memory, random registered readies,
  random latency and gaps, some SLVERR and DECERR. It is reset inside every drain (its state
  lost, its memory kept) and in about 40 % of the drains drives random values on every
  response signal;
* the reset-tree model (``nj_sub_drain_tb_rst``) raises ``drain_i`` at a random point of the
  traffic, asserts the bridge model's reset inside the drain and lowers ``drain_i`` only
  after ``open_o`` has been low; power-on resets come under traffic and inside drains;
* the checker (``nj_sub_drain_tb_chk``) models the specification from the SoC-side
  handshakes; the bound checker ``nj_axi_sub_face_drain_checker`` runs beside it.

Checked in every cycle:

* W at the SoC side: WREADY exactly "W register empty or its beat leaving", so one beat at
  most ahead of its AW; the registered beat leaves only while an AW accepted in an earlier
  cycle owes beats, to the bridge in normal mode and dropped in drain mode; a beat owed to
  no AW is kept across drain mode and forwarded after the release;
* normal mode: AR and AW held off, valid and ready, at the open limits; B and R passed
  unchanged; every handshake on one side a handshake on the other;
* drain mode: no valid or ready on the bridge side, AW and AR ready 0, a B only for the
  oldest open AW with its W burst complete, R beats only for the oldest open AR with RLAST
  on beat ``ARLEN`` + 1 alone, SLVERR with R data 0, except a B or R beat presented in the
  last normal cycle, which keeps its payload;
* both modes: B and R valid and payload stable until the handshake, across the changes of
  mode too; the IDs those of the oldest open transaction, the bits above ``IdWidth`` zero;
  the open limits; ``open_o`` and ``busy_o``; no drain longer than 30,000 cycles (the
  longest is printed) and no 20,000 normal-mode cycles without a handshake.

At the end every transaction must have been answered exactly once, and a run fails if a
scenario of the table below was never reached. A throughput phase then runs single-beat
writes, AW and W presented together, each write after both handshakes, against a bridge
model with its readies high and B at once, for 600 cycles; it must reach 0.95 writes per
cycle (``PERF axi_sub_face_drain``).

Tests (``tests.txt``; seeds 1 to 3 per set, ``+drains=800``):

.. list-table::
   :header-rows: 1
   :widths: 28 12 24 18 18

   * - tests
     - ``IdWidth``
     - ``MaxRdOpen``, ``MaxWrOpen``
     - run time (s)
     - writes per cycle
   * - ``dflt_s1`` to ``_s3``
     - 4
     - 16, 16 (the unit's defaults)
     - 6.9 to 7.1
     - 1.000
   * - ``cluster_s1`` to ``_s3``
     - 4
     - 36, 36 (the host slave's)
     - 9.4 to 10.1
     - 1.000
   * - ``small_s1`` to ``_s3``
     - 3
     - 2, 3
     - 5.1 to 5.3
     - 1.000

The nine tests pass, 41 s wall at two jobs. Scenario counts at seed 1:

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - scenario
     - ``dflt``
     - ``cluster``
     - ``small``
   * - drains
     - 908
     - 899
     - 897
   * - drain entered with a W beat waiting for its AW
     - 95
     - 57
     - 268
   * - drain entered with W beats owed
     - 708
     - 768
     - 550
   * - drain entered at an open limit
     - 494
     - 507
     - 769
   * - W beat taken before its AW, normal mode
     - 4,526
     - 1,659
     - 12,545
   * - W beat taken before its AW, drain mode
     - 698
     - 746
     - 529
   * - beats carried over a drain, forwarded after the release
     - 758
     - 765
     - 759
   * - W beats dropped in drain mode
     - 98,317
     - 224,467
     - 24,217
   * - power-on resets (of them inside a drain)
     - 38 (9)
     - 48 (21)
     - 47 (21)

The longest drain took 19,438 cycles (``cluster``). The mutation table's rows ``m41`` to
``m49`` run against this bench (section "Mutation testing").

Independent checks
------------------

* **Spike.** ISA tests (``dv/tests/cases/isa_*``) use no custom opcodes. They run on Spike
  (``spike --isa=rv32imafd --priv=m --log-commits``) and on the cluster model, and the commit
  logs (PC, instruction, integer and FP register writes, memory addresses) are compared up
  to the program's store to ``tohost``; values read from counter CSRs are not compared.
  Spike is the real Spike, packaged for Python as the PyPI package ``spike``. A test folder
  holding ``spike_steps`` also gets Spike's commit log of its kernel written into its build
  folder before the simulation (``spike_commits.log``), which its host program compares
  with the design step by step (``dbg_step_spike``). Spike places a
  UART at ``0x1000_0000``, the cluster base, so the runner takes Spike's own device tree
  (``--dump-dts``), removes the UART, declares the TCDM and the register windows as memory and
  compiles it with ``dtc`` (Debian ``device-tree-compiler``) for ``--dtb``. On the design the same
  programs run as top-level tests: the host wakes hart 0, and the trace scoreboard compares the
  design's commits with the model, which agrees with Spike.
* **riscv-tests.** The official ISA suite (``dv/tests/fixtures/riscv-tests``, copied
  unchanged with its licence and ``SOURCE``; ``isa/rv32*`` with the ``rv64*`` sources they
  include, ``isa/macros`` and ``env/encoding.h``) runs in the project's own environment
  (``dv/tests/cases/rv_env``): ``riscv_test.h`` boots hart 0 from ``BOOT_ADDR``, clears the
  integer and FP registers, installs the suite's trap vector and ends pass, fail or an
  unexpected trap by storing ``TESTNUM`` to ``tohost`` (Spike's exit) and to the hart's EOC
  register; ``link.ld`` keeps the whole test in TCDM and pads the image to 64 bytes (a refill
  of a line holding a never-written word answers with an error, which would fault the last
  instructions of a test whose code ends the image). A line ``riscv-tests:<suite> <cfg>
  <seed>`` of ``dv/tests/top.list`` stands for every test in the suite's ``Makefrag`` list;
  each test is three runner entries: the model (``model/<cfg>/rv32ui-p-add``, TESTNUM must
  be 1), Spike (``spike/<cfg>/rv32ui-p-add``: Spike's exit code must be 0 and its commit log
  must match the model's) and the design (``sim/<cfg>/rv32ui-p-add/<seed>``: the host
  program ``nj_host_rvtest.c`` requires EOC code 1, the trace and memory scoreboards compare
  with the model). rv32ui, rv32um, rv32ua, rv32uf, rv32ud and rv32mi run at edge_main; all
  but rv32ud at sensor_node (FLEN 32). Spike runs with ``--isa=rv32imafd_zicntr``
  (``rv32imaf_zicntr`` at sensor_node); ``misa.X`` (set on the cluster's harts) and reads of
  ``marchid`` and ``mimpid`` are not compared (``rv32mi-p-csr`` shifts ``misa`` and uses the
  result, so its Spike comparison differs one commit later: an expected failure). The
  ``rv32mi`` tests ``csr``, ``ma_fetch``, ``scall`` and ``sbreak`` include the ``rv64si``
  sources, copied unchanged into the fixture. The tests that cannot pass on the M-mode-only
  hart are listed in ``dv/tests/known_failures.txt`` and the known issues with their reasons.
* **Random multi-hart programs.** ``rnd_multi.<n>`` and ``reset_rerun.<n>`` (variant ``n``:
  ``gen.py --variant n``, its own build folder) run a program that ``gen.py`` draws from seed
  ``n`` on every hart at once: a private phase per hart (integer ALU, multiply and divide,
  loads and stores of every size, forward branches, FP32 and, at FLEN 64, FP64 arithmetic,
  fused multiply-add, division and square root, conversions, compares, classify, moves, FP
  loads and stores, static and dynamic rounding modes) on its own TCDM region, then a shared
  phase: commutative AMOs on shared words, an LR/SC increment loop, the hardware barrier and
  reads of the final shared words. Spike runs all harts at once (``-p``) and each hart's
  commits from ``main`` to ``rnd_private_end`` are compared with the stand-alone model's
  (``run_spike_multi``); the design runs with the model in lock step for the whole program.
* **NumPy.** Each kernel's generator script writes the inputs and the expected result; for
  reductions it computes the reference in the kernel's summation order (for example four
  partial sums for the dot product), so the tolerance only covers fused versus unfused
  rounding.
* **SoftFloat.** Random FPU vectors in every rounding mode come from ``softfloatpy`` in the
  FPU unit bench; the model uses SoftFloat through Spike's build.

Kernel build
------------

Kernels are compiled with ``riscv64-unknown-elf-gcc -march=rv32imafd -mabi=ilp32d -O2
-nostdlib -ffreestanding`` with ``dv/sw/crt0.S`` and ``dv/sw/link.ld``: code, data and stacks
resident in TCDM from ``ClusterBase`` (``0x1000_0000``), one stack per hart at the top of the
TCDM, ``mtvec`` set to a trap handler that ends the hart with code ``0x100 | mcause``. The
start-up code sets ``mstatus.FS``, clears the registers, calls ``main(hart index)`` and
reports ``main``'s return value to ``tohost`` (Spike's exit) and to the hart's EOC register,
then waits in ``wfi``. ``dv/sw/nj_custom.h`` gives ``.insn`` macros (C and assembly) for
``scfgr``, ``scfgw``, ``frep.o`` and ``frep.i`` of the ISA chapter and the stream register
indices; ``dv/sw/nj_kernel_regs.h`` the control-block addresses and custom CSRs. The kernel suite's
helpers are ``dv/sw/nj_kernel.h`` (element type per configuration, stream jobs, barrier,
measurement window through ``PERF_CTRL``, the ``.noinit.result`` section for results that
need not be loaded, the streamed FREP loop of AXPY and ReLU and the register-blocked FREP
loops of GEMM and the convolution) and ``dv/sw/nj_kernel_host.h`` (host side: run, read
results, compare with the model's memory and with NumPy's bound, print the ``PERF`` lines).

Code that several tests share lives in ``dv/tests/common/``, included by relative path:

* host side: ``nj_test_host.h`` (the steps of the Q-channel, wake, host-slave and
  DMA-interrupt tests: the failure record ``check()``, opening the driver and loading the image,
  hart 0's EOC wait or poll, the ``HART_STATUS`` poll for a sleeping hart, the bench's delay
  and Q-channel requests, an accepted quiesce and its end, the checks of a stop ended by
  ``QACTIVE``, a kernel word compared with the model's memory); ``nj_qch_wfi_host.h`` (the
  whole host program of ``qch_ext_store_wfi`` and ``qch_fetch_wfi``); ``nj_dot_host.h``
  (``dot_fp64``, ``dot_fp64_unrolled``); ``nj_result_host.h`` (the FP-subsystem tests);
  ``nj_dma_ref.h`` (the DMA tests' reference of copies, driver open, hart 0's run);
  ``nj_dbg_host.h`` (the debug tests' start, run without a debugger and EOC poll);
* kernel side: ``nj_fp_kernel.h`` (result words, 1-D stream jobs, FPU-busy counter, WFI
  until the FP subsystem is idle), ``nj_fp_elem.h`` (the FLEN-wide element and its
  instruction strings, the streamed FREP sum), ``nj_dot4_kernel.h`` (the four-accumulator
  streamed dot product), ``nj_spin_kernel.h`` (the Q-channel tests' busy loop),
  ``nj_ecc_kernel.h`` (TCDM ECC registers, SECDED syndromes, injection),
  ``nj_trap_skip.S`` (a trap handler that records the trap and skips the instruction),
  ``nj_fp_acc_asm.h`` (assembly macros of the debug tests' FREP accumulators);
  repeated asm sequences are statement or string macros, so a kernel's code is laid out as
  when they were written in place;
* generators: ``nj_gen.py`` (command line, FP format per configuration, error-bound factor,
  C array writer, the dot-product inputs and references).

Moving code into these files left the kernel images (``kernel.bin``, ``kernel.nji``,
``ext.njx``) of all 317 test and configuration pairs of ``dv/tests/top.list`` and every
header the generators write byte for byte unchanged; the 58 simulations of the tests whose
host programs moved there gave
the same ``PERF`` lines, end times and scoreboard counts as before (only informational
``HOST`` lines differ).

The TCDM holds zero with valid check bits after its initialization (TCDM chapter), so
kernels may use words the host never wrote, stacks included. The driver image
(``kernel.nji``, format ``NJI1``) has one section, the image from ``ClusterBase`` (``.bss``
included) padded to 8 bytes; the DPI back end writes it with 64-bit accesses. The runner also
writes the ELF, a raw binary (Spike, model boot runs), a disassembly and ``kernel_syms.h``
(``NJ_SYM_<name>`` addresses of global symbols) for the host program.

Test runner
-----------

``dv/run.py`` (Python 3, standard library only) is called by the Makefile:

* ``python3 dv/run.py sim --cfg <cfg> --test <test> --seed <n>`` runs one top-level test;
* ``python3 dv/run.py test`` runs every unit bench (each ``dv/unit/<bench>/tests.txt``, built
  from ``dv/unit/<bench>/bench.f`` into ``build/unit/<bench>/``) and every line of
  ``dv/tests/top.list``, printing ``PASS``, ``FAIL`` or ``XFAIL`` per test and a closing
  ``N passed, N failed`` line; the exit code is non-zero when a test not listed in
  ``dv/tests/known_failures.txt`` failed;
* ``python3 dv/run.py model --cfg <cfg> --test <test>`` runs a test on the stand-alone model;
* ``python3 dv/run.py spike --cfg <cfg> --test <isa_test>`` compares model and Spike commit
  logs;
* ``python3 dv/run.py build --cfg <cfg>`` only builds the simulation;
* ``python3 dv/run.py coverage`` merges the line, branch and cover-point coverage of the
  last regression (``make coverage``); ``cover-report`` the cover points alone;
* ``python3 dv/run.py mutants`` runs the mutation table (``make mutants``).

The unit benches of one unit share the list of the RTL they read (``tcdm/tcdm_bench.f``,
``stream/stream_rtl.f``, ``dma/dma_rtl.f``, ``fpss/fpss_rtl.f``, ``axi_path/axi_path_rtl.f``
under ``dv/unit/``); the lists of bound checkers stay one line each in every ``bench.f``, so
``make pnr-smoke`` can leave them out. The TCDM benches (``tb_tcdm``, ``tb_tcdm_rel``,
``tb_tcdm_rules``) include ``dv/unit/tcdm/tb_tcdm_dut.svh`` (clock, resets, the signals and
instance of ``nj_tcdm``, the request builder, one request held until its grant, idle
inputs) and, where they flip stored bits through the SRAM model, ``tb_tcdm_inject.svh``.
Their 24 tests' logs are unchanged by that move, apart from the source line of
``$finish``; the other units' benches read the same files in the same order as before
(their expanded file lists compared, not rerun).

Entry kinds of ``dv/tests/top.list``: ``<test> <cfg> <seed>`` (a folder of
``dv/tests/cases``); ``<test>.<n> <cfg> <seed>`` (variant ``n`` of a generated test);
``riscv-tests:<suite> <cfg> <seed>`` (every test of a riscv-tests suite, one entry each).
Tests named ``isa_*`` and riscv-tests also get a Spike comparison of their commit logs,
tests named ``rnd_*`` the multi-hart Spike comparison. A test may bring its own ``link.ld``;
sections named ``.ext*`` (code and data in external memory) are written into ``ext.njx`` and
loaded into the narrow master's memory agent and the model (``+ext_image``), and the agent's
error ranges of ``plusargs.txt`` also go to the model, where instruction fetches from them
fault.

For debugging the bench while the integration is incomplete, ``NJ_DV_RTL=<dir>`` makes the
runner take the RTL file lists from a copy of ``rtl/`` (for example under
``build/dv/standin/``); CI never sets it.

One Verilator build per configuration (``build/dv/<cfg>/``) is reused by every test; it is
rebuilt only when a source file changed. ``run.py test`` runs the regression as one pipeline
on ``--jobs`` cores. Every build groups its generated C++ into three compilation units per
C++ job (``--output-groups``; Verilator's default of one per job left the edge_main build
with four units of about 28 MB each), compiles the fast files at ``-O1`` (half the compile
time of Verilator's default ``-Os``; simulations measured 0 to 35 % slower) and the run-once
files at ``-O0``. The two cluster builds are the critical path: they start first, each with
``--jobs`` C++ jobs, at normal priority. The unit benches build beside them at niceness 10
(none when a run builds no cluster), two at a time with two jobs each, and fill the cores
the cluster builds leave idle; runs are not niced, as their timeouts are wall-clock times (a
niced 56 CPU-second simulation ran out of its 30 minutes on the loaded machine). Every unit
test starts as soon as its bench is built, the model runs and Spike comparisons of the
top-level tests run during the builds, and each configuration's simulations start as soon as
it is built, ahead of every queued unit test and model run, the longest first (by their CPU
times in the build folder's last run where it has them, else by the length of each test's
model commit log); at most ``--jobs`` single-threaded runs at a time.
``build/test_times.txt`` receives the wall time and the CPU time (its processes and their
children) of every build and run.
``--filter <regex>`` runs only the runs whose names match. Verilator runs in the
repository with relative source paths and the C++ compile goes through ``ccache`` with
``CCACHE_BASEDIR`` at the repository, so a fresh clone compiles from the cache of an
earlier one. A test passes when the simulation prints ``TEST PASSED``, exits with 0 and no
``TEST FAILED``, ``%Error`` or assertion failure appears in its log. Logs are in
``build/dv/<cfg>/<test>_<seed>/``.

Netlist smoke test
------------------

``make pnr-smoke PART=<partition>`` (integration guide) builds a unit bench with the routed
netlist of a layout partition in place of its RTL (the platform's combinational cell models,
the flip-flop and SRAM macro models of ``rtl/tech/asap7_models``) and runs every test of the
bench's ``tests.txt`` on it. The Makefile names the bench (``PNR_SMOKE_<partition>``); it
reaches the partition through its ports only, and the assertion lists whose checkers are
bound into the partition's internals are left out of its file list
(``PNR_SMOKE_SKIP_<partition>``, one or more file-list lines). Files, file lists and
``+incdir+`` folders of the bench's ``bench.f`` are taken relative to the bench folder; a
bench with a ``gen.py`` first has it write its inputs into the work folder, as ``make test``
does. Each of these benches is also a unit bench of ``make test``, on the RTL and with those
checkers.

``PNR_SMOKE_NETLIST=<file>`` runs the same bench on another netlist of the partition in place
of the routed one, typically the synthesized netlist of a layout's first step or of the
layout screen (``results/asap7/<partition>/base/1_2_yosys.v`` in its work folder), so the
synthesis front end's reading of the RTL is checked before a layout exists:

.. code-block:: sh

   make pnr-smoke PART=nj_fpu BUILD=build/x JOBS=2 \
     PNR_SMOKE_NETLIST=build/x/screen/nj_fpu/results/asap7/nj_fpu/base/1_2_yosys.v

The build and the logs go to the same work folder as for the routed netlist
(``$(BUILD)/pnr-smoke/<partition>``); the first line of the output names the netlists used.

A partition that places other partitions as block macros (``PNR_ABSTRACT``: ``nj_fpss``
places ``nj_fpu``; ``nj_dma`` places ``nj_dma_front``, ``nj_dma_cdc_bridge``,
``nj_dma_tcdm`` and ``nj_dma_realign``) has these blocks as cells in its netlist, so its
smoke test needs their netlists too. ``PNR_SMOKE_BLOCKS_<partition>`` lists them, and each
block's routed netlist (``$(BUILD)/pnr/<block>/``), or the file
``PNR_SMOKE_NETLIST_<block>`` names, goes on the command line beside the partition's. The
blocks' RTL checkers are left out with the parent's (``PNR_SMOKE_SKIP_<partition>`` names
both lists). A module defined in more than one of these netlists fails the run before the
build, as Verilator would keep its first definition without a word:

.. code-block:: sh

   make pnr-smoke PART=nj_fpss BUILD=build/x JOBS=2 \
     PNR_SMOKE_NETLIST=build/x/pnr-screen/nj_fpss/results/asap7/nj_fpss/base/1_2_yosys.v \
     PNR_SMOKE_NETLIST_nj_fpu=build/x/pnr-screen/nj_fpu/results/asap7/nj_fpu/base/1_2_yosys.v

Smoke benches:

* ``fpss_sensor_node`` (``nj_fpss`` with ``nj_fpu``): the FP subsystem bench at sensor_node,
  which drives and watches ``nj_fpss`` through its ports only (offload interface, sync
  responses, TCDM data port, stream ports, FP write and issue trace ports); both the FP
  subsystem's and the FPU's bound checkers are left out. Expected values from ``gen.py``
  (softfloatpy).
* ``dma_sensor_node`` (``nj_dma`` with its four blocks, and each block alone): the DMA bench
  at sensor_node; for ``nj_dma`` the DMA checkers (bound into ``nj_dma``, its launch, lane,
  hart-port and TCDM units and the front end) and the common cells' checkers (FIFOs, skid
  buffers, arbiters and CDC FIFOs, bound by module name) are left out. Expected values from
  the bench's reference model of the DMA chapter (launch results, the cause of every
  transfer, both memories after every batch, status, interrupts and event outputs).

* ``stream_ports_sensor_node`` (``nj_stream``): the ring bench of ``dv/unit/stream_indirect``
  at sensor_node. Both stream units are the netlist, the port muxes RTL, on the banked TCDM
  model with random grants (50 to 100 %) and error words; the bench pops, reserves and
  pushes with random gaps. Tests: random (200 jobs: gathers, scatters and affine reads),
  errors, flush, reset. Every request of every port, every popped element and every write
  is checked against the bench's reference of the stream chapter; at the ports, ``active_o``
  (the core complex's clock enable) must be high whenever the ports show that the unit needs
  its clock: read data at the head, ``port_busy_o``, a request presented on either port,
  ``drained_o`` low, or a response due (a grant one or two cycles earlier, no flush since).
* ``power_ports`` (``nj_power``): ``tb_power`` built with ``NJ_TB_PORTS_ONLY`` at
  sensor_node (two harts, four watched AXI ports). It leaves out the core complex (the hart
  status comes from the bench alone, so ``gate_enables`` is not run); the host gate and the
  host slave's CDC bridge stay RTL; the other three watched ports' subordinates answer SLVERR
  in the upper half of their 256-byte windows, so the drain monitors must close a
  transaction on an error response. Tests: accept_deny (directed latencies, denials by
  activity and timeout, host accesses held at the closed gate, then 30 random rounds with
  traffic and backpressure on every watched port and a reset under traffic), quiet_window,
  reset_idle (QACTIVE low through resets of an idle cluster) and reset_stopped (QREQn low
  through reset: STOPPED until QREQn rises, a held host access, then EXIT; test plan). In
  every cycle QACCEPTn, QDENY, both stops, the denial event, the gate's
  state and the host waiting flag are compared with the bench's reference model
  (``nj_power_tb_ref``).
* ``core_ports_sensor_node`` (``nj_core``): the core bench ``tb_core`` built with
  ``NJ_TB_PORTS_ONLY`` at sensor_node (32 KiB TCDM, FLEN 32), which leaves out its
  debug-entry priority sequence (it samples the execute stage); the checkers of
  ``dv/assert/core`` and ``dv/assert/debug`` are its ``core_checkers.f``. Its models drive
  every port: fetch with random misses, the TCDM data port with a random grant and error
  words, the peripheral and external ports with random ready and latency, the FP
  subsystem's credits (returned after up to ``+olat`` cycles) and sync responses, interrupt
  levels, the debug port and a clock gate formed as the core complex forms it. Tests (95,
  fixed seeds): the core bench's programs and random streams, a single-precision offload
  program, and the riscv-tests ISA programs of ``rv32ui``, ``rv32um``, ``rv32ua`` and
  ``rv32mi`` (linked for the bench, data in the TCDM) except the three the hart cannot pass
  (known issues); every program but the self-checking ones (interrupts, WFI, CSRs the core
  chapter fixes, memory errors, offload, debug, ``rv32mi-p-csr``) is compared commit by
  commit with Spike on the trace ports, and every program reports pass or fail through its
  store to ``tohost``. ``make test`` runs it on the RTL with the checkers (95 tests, 12.3 s
  of simulation in all with coverage instrumentation; build with ``gen.py`` 67 s).
* ``debug_ports`` (``nj_debug``, sensor_node): a debugger on the DMI in the SoC clock domain
  (random request gaps and response backpressure, single and back-to-back accesses) and a
  behavioural hart per hart index in the cluster domain (random halt, resume and
  acknowledge delays, an acknowledge held on request, reset two cycles after
  ``ndmreset_o``); every read is compared with the bench's reference model of the debug
  specification's registers (``nj_debug_tb_ref_pkg``), and the hart port's handshake,
  payload, ``haltreq``, ``resumereq``, ``ndmreset_o`` and both pending outputs are checked
  every cycle. Tests: directed (every field and command check, ``cmderr`` 1 with a held
  acknowledge, ``ndmreset`` with a command in flight, ``dmactive`` = 0), random (150 rounds
  twice, power-on resets under traffic) and sticky (``cmderr`` 1 is kept when the busy
  command then fails).
* ``l1_ports_sensor_node`` (``nj_l1_icache``): its own bench, ``tb_l1_ports``, plays both
  L0 ports (at most four requests outstanding per port, one per line, held until ready; a
  flush as an L0 asks it, after its own responses) and the AXI refill memory (random AR
  ready and R gaps, 30 and 60 % backpressure, interleaved bursts, SLVERR or DECERR on one
  beat of each line of two error regions). Phases: directed latencies (hit 2 cycles, miss
  ``7 + d``), the tagged next-line prefetch and its page limit, two ports missing on one line
  in one cycle (one refill, both answered together), refill errors (not allocated),
  invalidation by a flush and by reset; random traffic with pauses of every port; fence.i of
  one port and overlapping flushes of both under traffic; a code update followed by a flush
  of both ports; two resets under traffic. Every response must answer an outstanding request
  of its port and carry the bench's memory image or ``err``; a clean response needs a refill
  of its line since the last flush ack or reset; every AR has the documented form, a free
  ID, a line not already in flight and a line a port asked for or its successor in the
  page. ``idle_o`` must be low after every cycle with activity at the ports (a request, flush
  request or ack, response, outstanding request, AR, R beat or outstanding burst), show no
  response, AR or ack while high, and be high after eight quiet cycles. Parity errors are
  not injected (that needs the SRAM models' ``inject_flip``; ``fetch_sensor_node`` does it).

Planted faults (each in a copy of the tree, built without the partition's bound
checkers, so only the port-level checks can catch them):

* ``nj_stream``: ``data_held_d`` left out of ``active_d`` (the clock enable drops while
  read data wait at the head): all four ``stream_ports_sensor_node`` tests fail
  ("active_o low with rd_valid 1", first in cycle 131 to 188).
* ``nj_power``: the drain timeout compared with ``>`` instead of ``>=`` (one evaluation
  too many): both ``power_ports`` tests fail (QDENY and the stops differ from the reference
  model, 146 and 6 mismatches).
* ``nj_core``: the LSU's TCDM grant record shifted in the presented request
  (``tcdm_req_valid_q``) instead of the granted one (``tcdm_pop``), so a request held by
  the grant also marks a response: 41 of the 95 ``core_ports_sensor_node`` tests fail, 36
  by the Spike commit comparison (a wrong load or AMO result, or a write-back that matches
  no open record, first in cycles 85 to 320) and 5 by the timeout (the program hangs); the
  54 that pass load nothing from the TCDM while the grant is withheld (``rand_s6`` runs
  with the grant always high).
* the routed ``nj_stream`` netlist with the output buffer of ``rd_data_o[3]`` replaced by
  an inverter (a copy of the netlist): all four tests fail on ``make pnr-smoke`` (popped
  element data differ from the reference in bit 3, first in cycle 25 to 85).
* the routed ``nj_core`` netlist with the output buffer of ``tcdm_req_o[10]`` (store data
  bit 3 of the lower word) replaced by an inverter: 31 of the 95 tests fail on ``make
  pnr-smoke``, 28 by the Spike commit comparison (a loaded value differing in bit 3, first in
  cycles 84 to 2,110) and 3 by the program's own check (``irq_prio``, ``irq_nest``,
  ``wfi_wake``); the 64 that pass read back no TCDM store to the first byte of a lower
  word (they load preloaded data only, or none).
* ``nj_l1_icache``: ``!mshr_busy`` left out of ``idle_d`` (``idle_o`` rises while a refill
  is outstanding): both ``l1_ports_sensor_node`` tests fail ("idle_o high after a cycle with
  activity at the ports", first in cycle 12, during the first refill; 693 and 403 errors).
* ``nj_l1_icache``: the replacement unit's ``clear_i`` tied low (a flush clears no valid
  bit): both tests fail ("clean response, not refilled since the clear", first in cycle 156;
  the directed lookup after a flush hits in 2 cycles where a miss of 13 is due).
* the synthesized ``nj_l1_icache`` netlist with an inverter after the flop of
  ``l0_rsp_o[3]`` (word 0, bit 2 of port 0's response line; a copy of the netlist):
  both tests fail on ``make pnr-smoke`` (response data differ from the memory image on both
  ports, which share the line, first in cycle 21 and 20, the first directed lookup).

Run on the routed netlists of the layouts, BUILD with a link to each layout's folder
(figures: Verilator build wall time with two jobs on the loaded machine, simulation wall
time summed over the tests):

* ``nj_stream`` (layout at 2b9e450, stream RTL unchanged since; 10,373 cells): 4 tests
  pass; 14,134 cycles; 5,839 data requests checked (1,548 of them writes), 1,508 index
  fetches (750 on the partner's port), 5,147 popped elements (55 error elements), 276 jobs;
  build 125 s, simulation 1.9 s. Every count and cycle figure equals the RTL run's.
* ``nj_power`` (layout at 2d2e36b; 1,100 cells): 2 tests pass; 2,621 cycles, 2,596 of them
  compared with the reference model; 41 accepts, 9 denials by activity and 7 by the
  timeout, 39 SLVERR responses on watched ports; every directed latency as on the RTL
  (accept 6, exit 4, timeout denial timeout + 6, QDENY fall 3, accept 3 cycles after the
  last response); build 29 s, simulation 0.05 s. The random rounds draw differently from
  the RTL build (accept_deny 2,143 cycles against 2,083; quiet_window 478 against 488)
  with the same ``+seed`` and ``+verilator+seed``: the bench's AXI manager and subordinate
  models draw in their own processes, and their random streams differ between the two
  builds (not investigated further; neither run depends on ``+verilator+seed``).
* ``nj_core`` (layout at 05269fd, core RTL unchanged since; 34,253 cell instances): 95
  tests pass; 86 programs compared with Spike (88,825 commits matched), 92,235 instructions
  retired, 81 offloads, 18 wakes from WFI, 245,253 cycles; ``gen.py`` 94 s, build 286 s
  (peak 680 MB), simulation 18 s. The matched commits and every program's outcome equal
  the RTL run's; the cycle counts do so only in 14 tests (among them ``rand_s6``, without
  random stalls: 14,155 cycles in both) and differ by up to 7 % in the others, as the bench
  models' shared ``$urandom`` draws run in another order in the netlist build (known
  issues, core bench).
* ``nj_dma`` (layout at b36c0af, RTL unchanged since but for comments and the row fan-out
  moved into ``nj_dma_rows``; 48,111 cells) with its four blocks' routed netlists
  (``nj_dma_front``, ``nj_dma_cdc_bridge``, ``nj_dma_tcdm``, ``nj_dma_realign``, layouts at
  c55e71a) in ``dma_sensor_node``: 14 of 14 tests pass; 66,860 transfers (65,636 of them in
  ``dma_sn_idwrap``; 46 ending in an error), 19,476 R and 87,073 W beats, 945,861 busy
  cycles; read and write beats per SoC cycle 0.9981 and 0.9884, launch 17 cycles, one beat
  launch response to done 25 cycles; build 215 s with three jobs (1.8 GB), simulation
  178 s. Every count, ``PERF`` figure and end time equals the RTL run's (``dv/run.py
  test``, same seeds). Each block's routed netlist alone passes the same 14 tests.

Runs on the synthesized netlists (``PNR_SMOKE_NETLIST``, the layout screen's synthesis of
each partition's ``config.mk``, ``1_2_yosys.v``, not routed), RTL at 19c9bc6, of the
partitions with a smoke bench before their layouts. Figures: cells of the
synthesized netlist, Verilator build wall time with two jobs on the loaded machine,
simulation wall time summed over the tests. In each run every test's printed counts, its
``PERF`` figures and its end time equal those of the same bench on the RTL
(``dv/run.py test``, same seeds):

* ``nj_dma_tcdm`` (9,788 cells), ``nj_dma_front`` (28,178) and ``nj_dma_cdc_bridge``
  (23,720, its CDC FIFOs' flags compared from two flops at that commit), each in
  ``dma_sensor_node``: 14 of 14 tests pass on each netlist; per netlist 66,859 transfers
  (65,636 of them in ``dma_sn_idwrap``; 46 ending in an error), 18,966 R and 86,098 W
  beats, 937,262 busy cycles; builds 79 s, 147 s and 115 s, simulation 26 s, 35 s and
  41 s. The bridge with its flag flops (716b79d; 22,729 cells) runs on its routed
  netlist (README, netlist smoke test).
* ``nj_ctrl`` (29,266 cells) in ``ctrl_sensor_node``: 2 of 2 tests pass (4 us each); build
  141 s, simulation 0.1 s.
* ``nj_fpu`` (20,845 cells) in ``fpu_sensor_node``: 5 of 5 tests pass; 99,950 results
  checked against the vector files (323,771 cycles); build 81 s, simulation 7.5 s.
* ``nj_axi_interconnect`` (24,151 cells) in ``axi_path_sensor_node``: 1 of 1 test passes;
  13,897 beats checked, 1,705 refill lines, reset under traffic; build 127 s, simulation
  2.0 s.
* ``nj_tcdm_xbar`` (10,582 cells) in ``tcdm_sensor_node``: 1 of 1 test passes; 45,087
  responses checked (directed, random and reset-under-traffic phases), 5.22 requests
  accepted per cycle, worst wait 7 cycles; build 82 s, simulation 0.5 s. On the screen's
  synthesis of the arbiters' order matrix (10,868 cells): 1 of 1 passes with the RTL run's
  figures (45,387 responses, 5.20 requests per cycle, worst wait 7 cycles, end at 28 us).

``nj_l1_icache`` in ``l1_ports_sensor_node``, on the layout screen's synthesis of
``syn/pnr/nj_l1_icache`` (RTL at 358cbff, the cache unchanged since 2633507; 18,794 cells
with the two ``fakeram7_64x256`` macros, 5,700 square micrometres; screen without violation,
worst +111.3 ps at ``axi_req_o``): 2 of 2 tests pass, with every count and ``PERF`` figure
and the end cycle of the RTL run. ``l1_ports_sn_s5`` (30 % backpressure): 6,839 requests (2
cut off by a reset), 6,837 responses checked (355 ``err``), 3,490 refills (1,402 prefetches,
483 with an error response), 15 flush acks, 44,446 cycles; ``l1_ports_sn_bp60_s6`` (60 %):
2,560 requests (2 cut off), 2,558 responses (116 ``err``), 1,463 refills (574 prefetches,
154 with an error response), 15 flush acks, 23,733 cycles. Both: L1 hit latency 2, miss
latency 13 (``d`` = 6), ``idle_o`` high 2 cycles after the last response, flush request to
ack 3 cycles. Build 129 s, simulation 0.9 s and 0.7 s (the RTL bench: build 19 s,
simulation 0.2 and 0.1 s). Its routed netlist passes the same
tests (README, netlist smoke test).

Runs of the block-macro parents and of ``nj_dma_realign`` on synthesized netlists, RTL at
358cbff (before their layouts). The five blocks were synthesized by the layout screen
(``make pnr-screen``: ``nj_fpu`` 20,946 cells, ``nj_dma_front`` 28,178,
``nj_dma_cdc_bridge`` 23,720 with its flags compared from two flops, ``nj_dma_tcdm`` 9,788,
``nj_dma_realign`` 6,333; each screen 0 violating endpoints at 250 ps). The parents'
synthesis reads their blocks' abstracts, which only a layout writes; in their place stood
OpenSTA's timing model (``write_timing_model``, WC and BC) of each block's synthesized
netlist with the block's SDC, in the block's screen folder where the parent's ``config.mk``
looks for it. The parents went through the flow's
synthesis step of their ``config.mk`` (its ``1_2_yosys.v`` target: the screen's ``synth``
target also needs the blocks' LEFs, so the screen itself was not run on them): ``nj_fpss``
26,058 cells and the ``nj_fpu`` cell (yosys 6 min 8 s, 185 MB), ``nj_dma`` 33,843 cells
and its four blocks' cells (1 min 8 s, 189 MB). Every block instance connects exactly its
netlist's ports (a Verilator lint of ``nj_dma``'s five netlists together: no
``PINNOTFOUND`` or ``WIDTH`` warning). Figures: Verilator build wall time with two jobs on
the loaded machine and its peak memory, simulation wall time summed over the tests. In each
run every test's printed counts, its ``PERF`` figures and its end time equal those of the
same bench on the RTL (``dv/run.py test``, same seeds, same commit):

* ``nj_dma_realign`` alone in ``dma_sensor_node``: 14 of 14 tests pass; 66,859 transfers
  (46 ending in an error), 18,966 R and 86,098 W beats, 937,262 busy cycles; read and
  write beats per SoC cycle 0.9981 and 0.9884, launch 17 cycles; build 593 s (0.4 GB),
  simulation 35 s.
* ``nj_dma`` with its four block netlists in ``dma_sensor_node``: 14 of 14 tests pass, with
  the same counts and figures; build 641 s (1.9 GB), simulation 121 s.
* ``nj_fpss`` with the ``nj_fpu`` netlist in ``fpss_sensor_node``: 10 of 10 tests pass;
  16,761 program items, 14,178 instructions issued, 2,803 sync responses, 9,702 FP register
  writes, 2,295 stream pops and 461 pushes, 1,541 FP loads and stores, 435 stream flushes,
  one reset under traffic, 49,439 program cycles; dot product 0.502 FPU operations per
  cycle, FP load-to-use 4 cycles; build 283 s (0.95 GB), simulation 2.6 s.
* planted fault: the ``nj_fpss`` run with a copy of the ``nj_fpu`` netlist whose output
  buffer of result bit 3 (``out_rsp_o[16]``) is an inverter: all 10 tests fail (an FP
  register written with bit 3 of the result flipped, first in cycle 12 to 73), so the
  block's netlist, not its RTL, runs under the parent's. Likewise the ``nj_dma`` run with a
  copy of the ``nj_dma_realign`` netlist whose ``out_data_o[3]`` leaves its flop through an
  inverter: all 14 tests fail (862 bench errors, destination bytes with bit 3 flipped, no
  AXI protocol or TCDM error).

Before these runs, with the RTL before the square root's exponent was written bitwise,
``fpu_sensor_node`` failed on the synthesized ``nj_fpu``: all five tests (350 of 20,800
results in each of the three traffic tests), every mismatch a ``sqrt.s`` of an operand with
an odd unbiased exponent whose result exponent was one too high. That line put back into a
copy of the tree, synthesized by the layout screen and run through ``PNR_SMOKE_NETLIST``,
fails the same way: all five tests, 350 of 20,800 results in each traffic test, 136 of
7,994 in ``fpu_sn_reset_traffic`` and 5 of 29,556 in ``fpu_sn_perf``. The cause is the front
end's typing of a select: slang (11.0.0 alone, and Yosys 0.69's ``read_slang``) gives a
bit- or part-select of a variable or struct field declared with a signed typedef
(``typedef logic signed [N-1:0] exp_t``) a signed type, so the select is sign-extended when it is
widened and makes the expression around it signed; IEEE 1800-2023 11.8.1 makes every
select unsigned, as Verilator does, and slang does so for a variable declared
``logic signed [N-1:0]`` directly. Four lines reproduce it (``a_i`` = 1: Yosys gives
``y_o`` = 4'b1111, Verilator 4'b0001):

.. code-block:: systemverilog

   typedef logic signed [3:0] t;
   t a;
   assign a = a_i;
   assign y_o = t'(a[0]);

The square root's ``exp_t'(opa.exp[0])`` was this construct. A search of slang's elaborated
design (``--ast-json``) of the whole cluster at both configurations finds three selects
typed signed, all of ``opa.exp`` in ``nj_fpu_divsqrt_lane``, where the sign has no effect (a
condition, and the operands of a concatenation). RTL that selects from a value of a signed
typedef writes the select inside a concatenation or declares the value ``logic signed``
directly.
``fetch_sensor_node`` does not build with ``nj_l1_icache``'s netlist: its parity injection
calls the SRAM wrappers' ``inject_flip`` inside the cache; the cache's smoke bench is
``l1_ports_sensor_node``.

Coverage
--------

Every build of the regression is instrumented: the unit benches and both cluster builds are
compiled with ``--coverage-line`` (line and branch points of every statement block, ``if``
and ``case`` arm) and ``--coverage-user`` (cover properties and covergroups), so coverage
comes from the builds the tests use; there is no second set of builds. Each unit test writes
``build/unit/<bench>/cov/<test>.dat`` and each top-level run ``build/dv/<cfg>/<test>_<seed>/
coverage.dat``. ``make coverage`` (``run.py coverage``, after ``make test``):

1. merges every coverage file of the last regression with ``verilator_coverage --write``
   (``build/coverage/merged.dat``) and writes it in lcov format (``--write-info``);
2. keeps the files of ``rtl/`` (``lcov --extract``; a unit bench names ``rtl/x.sv`` through
   its file list as ``dv/unit/<bench>/../../../rtl/x.sv``, which the runner rewrites to
   ``rtl/x.sv`` in the merged file, so the unit benches' and the cluster's counts of one file
   add up): ``build/coverage/rtl.info``;
3. reports lines and branches overall, for each unit folder of ``rtl/`` (its generated
   register block included) and for each generated register block on its own row
   (``rtl/ctrl/gen``, ``rtl/dma/gen``) with ``lcov --summary`` against the target of 90 % each
   (``build/coverage/summary.txt``; per file: ``lcov --list build/coverage/rtl.info --rc
   branch_coverage=1``); a figure below the target fails the target;
4. reports the test plan's cover points (below).

Scope and exclusions are in one file, ``dv/coverage/coverage.vlt``, each with its reason:
the environment, agents, bound checkers and formal wrappers are not instrumented (speed);
unit bench sources are instrumented but not reported. The PeakRDL-generated register blocks
(``rtl/ctrl/gen``, ``rtl/dma/gen``: field storage, software write enables and clears, the
read-back multiplexers) are measured like the hand-written RTL. The exclusions of RTL are
the load enables of the control block's nine single-pulse fields in ``nj_ctrl_regs`` (the
generator loads them in every cycle, so the ``if`` has no reachable else; the line below
each, the load itself, goes with it: nine ``if`` lines and nine loads) and the SRAM model's
fault-injection hook in ``nj_tech_sram_sp`` (a test-bench function, not synthesized). A
unit below the target gets tests, not exclusions.

Cover points of the test plan are collected under their plan names: a plan point
``<group>.<point>`` is a top-level count of the environment (``cover_counts.txt``), or a
cover property or covergroup bin named ``<group>_<point>``; a point over a set of values
(``core.trap_each_cause``, ``fpu.rm_each``, ``tcdm.amo_each`` and the other "each" points)
has one cover property per value, ``<group>_<point>__<value>``, and is hit when every value
is (the report gives the values not hit). The plan's cover properties are bound into the
units in every build of the regression (a bind whose module is not in a build is ignored):
``dv/coverage/nj_plan_cover.sv`` into ``nj_fifo``, ``nj_rr_arbiter``, ``nj_cdc_fifo``,
``nj_stream_fifo``, ``nj_fpss_seq`` and ``nj_power``; ``nj_plan_cover_core.sv`` into
``nj_core``, ``nj_core_exec``, ``nj_l0``, ``nj_l1_icache`` and ``nj_l1_icache_mshr``;
``nj_plan_cover_units.sv`` into ``nj_fpu``, ``nj_fpss_seq``, ``nj_stream``,
``nj_tcdm_bank``, ``nj_axi_to_tcdm``, ``nj_axi_err_sub`` and ``nj_ctrl``. They read the
units' internal signals through the bind connections (the checkers' ports are plain bits),
so a renamed signal breaks the build rather than the count; ``tcdm_aging`` counts
``tcdm.aging_win`` and ``tcdm.conflict_all_ports``. The one table
``dv/coverage/cover_points.txt`` names the points collected under another name and gives,
for every point not collected, the reason. The report (``build/cover/report.txt``) lists
each point as ``HIT``, ``NOT HIT`` or ``MISSED`` (with the reason).

Mutation testing
----------------

``dv/mutants/mutants.tsv`` is the mutation table: 30 one-line faults drawn once by
``dv/mutants/draw.py`` (Python's ``random`` on one fixed seed; the script was run once and
its output committed), spread round robin over the unit folders that have a unit bench
(``common``, ``core``, ``fetch``, ``fpss``, ``stream``, ``tcdm``, ``dma``, ``axi``,
``ctrl``), alternately in control logic (a line naming a handshake, state, enable, counter
or select) and in datapath logic, 15 of each; each applies one operator (relational,
logical, bitwise, constant or arithmetic inversion, dropped negation). ``rtl/tech`` is
tested by the common bench; ``rtl/power``, ``rtl/debug`` and ``rtl/top`` had no unit bench
when the table was drawn and are not drawn (known issues). The rows ``p1`` to ``p3`` are
planted bugs (the table below and the test plan). Rows written by hand after the draw:
``m31`` to ``m33`` (the power controller, against ``dv/unit/power``), ``m34`` to ``m36``
(the debug module, against the four tests of ``dv/unit/debug_ports``), ``m37`` (the narrow
master's and DMA manager's SoC-face drain ``nj_axi_face_drain`` in ``rtl/axi``, against
``dv/unit/axi_face_drain``), ``m38`` (the FP sequencer's discard counts, against
``fpss_frep_req`` first), ``m39`` and ``m40`` (the DMA engine's register slices around the
realignment, against ``dv/unit/dma``), ``m41`` to ``m49`` (the host slave's SoC-face drain
``nj_axi_sub_face_drain`` in ``rtl/axi``, against ``dv/unit/axi_sub_face_drain``) and
``m50`` (the DMA staging sets' reset, against the reset test of ``dv/unit/dma`` and
``dv/unit/dma_sensor_node``); a comment line of the table says so for each group. The table
has 53 rows: 50 mutants (30 drawn, 20 by hand) and the 3 plants.
Columns: id, unit, class, file, line, original statement, mutant, the unit tests run
(``bench/test``, in order), result, the test that kills it; lines starting with ``#`` are
comments. A row runs unit-bench tests only: a top-level test would need a cluster build per
mutant (below, for ``m37``, ``m38`` and ``m50``, run once by hand).

The debug module's rows, run with ``python3 dv/run.py mutants --filter '^m3[456]$'`` (3
jobs, 240 s wall), are all killed by ``debug_ports_directed``:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - row
     - mutant
     - killed by
   * - ``m34``
     - ``nj_debug_abstract`` (control): a command write starts while ``cmderr`` is
       nonzero (``assign cmd_go = acc_command && !busy;``, the ``cmderr_q == CmdErrNone``
       term dropped)
     - the bench's hart saw an access the reference model did not send, then ``data0``
       read ``0x20000005`` where an ignored command leaves 0
   * - ``m35``
     - ``nj_debug_ctrl`` (control): ``dmcontrol``'s hart fields are written while an
       abstract command is busy (``assign hart_wr = active_wr;``)
     - hart 0's halt request set where the model keeps it 0 (the write during a busy
       command)
   * - ``m36``
     - ``nj_debug_abstract`` (data): the register number mapping inverted (``==`` made
       ``!=`` in the CSR select of ``regno_q``)
     - the first abstract FPR write reached hart 1 with regno ``0x023`` where the model
       sends ``0x003`` (FPR 3)

The rows of ``nj_axi_face_drain`` and of the FP sequencer, run with ``python3 dv/run.py mutants
--filter '^m3[78]$'`` (2 jobs, niced, beside other builds: 51 s wall with a cold compiler
cache, 14 s with a warm one), are killed by the first test of each row:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - row
     - mutant
     - killed by
   * - ``m37``
     - ``nj_axi_face_drain`` (control): in drain mode R taken only while the manager
       side's ready is high, ``s_r_ready_o`` the manager's ready in both modes
       (``assign s_r_ready_o = m_r_ready_i;``)
     - ``axi_face_drain/narrow_s1`` (50 s with the build): the bound checker's
       ``a_drain_accepts`` (drain mode refuses an answer), 19,000 ns into the run
   * - ``m38``
     - ``nj_fpss_seq`` (control): the core's abort request at the head in discard mode
       does not end the body part (``if (disc_req_cut)`` made ``if (1'b0)``)
     - ``fpss/fpss_frep_req`` (49 s with the build): the sequencer's ``a_idle`` against
       the FREP reference, 2,485,000 ns into the run: ``idle_o`` 0 where the reference has
       no loop and both discard counts 0 (the mutant's body part waits for body words the
       core never sends)

The same two mutants were run once against the top-level tests of their defects, each on a
scratch copy of the sources with one edge_main cluster build (12 and 13 min wall, niced, beside
other builds). ``m38`` fails ``dbg_halt_frep_body_trap`` (seed 181) in its first trap round
(the control round halted after 718 cycles): the same ``a_idle`` of the sequencer bound in
the cluster. ``m37`` passes both ``ndm_stray_ext`` (seed 181) and ``ndm_stray_dma``
(seed 183): in the cluster the manager side of each drain is a CDC bridge's SoC side, whose
R FIFO's ready flop resets to 1, so during the held system reset the mutant's pass-through
ready is high and R is absorbed as the unit's constant does. The mutant shows only where the
manager side's ready is low in drain mode, as with the unit bench's manager model in reset
(the drain's own ready is the AXI chapter's rule, not the bridge's reset value).

The DMA engine's rows, run with ``python3 dv/run.py mutants --filter '^m(39|40)$'`` (2
jobs, niced, beside other builds, 88 s wall with a warm compiler cache) and ``python3
dv/run.py mutants --filter '^m50$'`` (88 s wall with the bench build on 1 job), are each
killed by the first test of their row:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - row
     - mutant
     - killed by
   * - ``m39``
     - ``nj_dma`` (control): the beats for a TCDM destination also enter the AXI
       destination slice (``assign axi_dst_valid = dst_valid;``)
     - ``dma/dma_baddesc`` (88 s with the build), in its closing pair of transfers
       (external to TCDM, then TCDM to external): the bench's memory compare finds the
       external destination's bytes from ``0x8000_0003`` wrong, and the second transfer
       does not complete within the bench's wait of 2,000,000 cycles; no checker fires
   * - ``m40``
     - ``nj_dma`` (control): the read engine takes its beats as accepted while the read
       slice is full (``.beat_ready_i (1'b1),`` in ``u_axi_rd``)
     - ``dma/dma_cross4k`` (19 s with the build): the handshake checker of the read
       engine's beats, ``a_valid_held`` (valid withdrawn before ready), 625 ns into the run
   * - ``m50``
     - ``nj_dma_stage`` (control): ``SRC``, ``DST``, ``LEN`` and the four strides of every
       present staging set left out of the reset, ``REPS1`` and ``REPS2`` still reset
       (``stage_q       <= '0;`` made ``;``)
     - ``dma/dma_reset``: ``check_reset_state`` finds the descriptor words of the present
       sets off their reset value 0 (the same edit applied by hand:
       252 errors, the first ``set 0 SRC 0x7ef6e1cc after reset, expected 0x00000000`` at
       the power-on check from the random initial state, cycle 89)

The same edit, applied by hand, fails the top-level ``dma_regs_reset`` at both
configurations in every checking step, each mismatch after a reset being the value written
before it (test plan, Status).

The host slave's SoC-face drain's rows, run with ``python3 dv/run.py mutants --filter
'm4[1-9]'`` (9 killed, 0 survived, 25 s wall), are each killed by the first of their six
tests, ``axi_sub_face_drain/small_s1``, and each also by ``axi_sub_face_drain/dflt_s1`` run
alone (the checks that kill ``m45`` and ``m48`` are from a run of those two rows, 27 s wall at
two jobs):

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - row
     - mutant
     - killed by
   * - ``m41``
     - ``nj_axi_sub_face_drain`` (control): the W register's beat goes to the bridge with no
       AW owing beats (``bridge_req_o.w_valid = w_reg_valid_q && !drain_mode;``, the
       ``w_owed`` term dropped)
     - the bridge model's check: a W beat at the bridge with no AW accepted in an earlier
       cycle
   * - ``m42``
     - ``nj_axi_sub_face_drain`` (control): an R beat presented in the last normal cycle is
       not kept in drain mode (``if (r_held_valid_q) begin`` made ``if (1'b0) begin``)
     - an R beat changed before its handshake
   * - ``m43``
     - ``nj_axi_sub_face_drain`` (data): drain-mode B responses OKAY
       (``b_drain.resp = AxiRespSlverr;`` made ``AxiRespOkay``)
     - a drain-mode B OKAY where SLVERR is due
   * - ``m44``
     - ``nj_axi_sub_face_drain`` (control): the R table popped on every R beat
       (``.pop_ready_i (r_fire && r_burst_last),`` made ``.pop_ready_i (r_fire),``)
     - an AR not held off at the open limit
   * - ``m45``
     - ``nj_axi_sub_face_drain`` (control): the AW gate counts the AWs owing W beats instead
       of the open AWs (``assign wr_room = (b_cnt != WrFull);`` made ``(w_cnt !=
       WrFull)``)
     - the bound checker's ``a_pass_gates`` (normal-mode AW gate wrong)
   * - ``m46``
     - ``nj_axi_sub_face_drain`` (control): a drain-mode B due with any AW open
       (``assign b_due = (b_cnt > w_cnt);`` made ``(b_cnt != '0)``)
     - a B before its write's last W beat
   * - ``m47``
     - ``nj_axi_sub_face_drain`` (control): the B copy held also in a cycle its B is taken
       (``b_held_valid_q <= bridge_rsp_i.b_valid && !soc_req_i.b_ready;``, the ready term
       dropped)
     - a B with the wrong ID and response, about 87,000 cycles into ``small_s1`` (the
       latest kill of the nine)
   * - ``m48``
     - ``nj_axi_sub_face_drain`` (control): the AR gate never closes (``assign rd_room =
       (rd_cnt != RdFull);`` made ``1'b1``)
     - the bound checker's ``a_gate_bound`` (more than ``MaxRdOpen`` ARs open)
   * - ``m49``
     - ``nj_axi_sub_face_drain`` (control): WREADY follows the bridge's W ready while the
       registered beat waits (``soc_rsp_o.w_ready = !w_reg_valid_q || w_reg_pop;`` made
       ``!w_reg_valid_q || bridge_rsp_i.w_ready``)
     - the exact-WREADY check ("W register empty or its beat leaving")

``make mutants`` (``run.py mutants``) copies ``rtl/``, ``dv/`` and ``lint/`` once into
``build/mutants/src`` and runs the rows there, ``--jobs`` rows at a time (``make mutants``:
``MUTANT_JOBS`` = 4). Before the first test of each of a row's benches, the row's line is
found by its original text (the nearest line to the recorded number that holds it, since
the RTL moves as it is edited; the report gives the new line of a row whose text has
moved), mutated, Verilator generates the bench's C++ and the file is restored; the C++ is
then compiled in an object folder of the row (``build/mutants/unit/<bench>/obj_<row>``,
removed after the row; unchanged code comes from ``ccache``; no coverage instrumentation)
and the row's tests run in order until one fails (the mutant is killed). While a row's
mutation is applied it holds its unit folder, and the folders the bench reads, through
readers-writer locks, so no other row's Verilator run reads a mutated file; compiles and
tests run side by side. A row whose original text is gone is reported as skipped (it is
redrawn after the merge that removed it, on the same statement where it moved). The target
fails when a mutant survives that the table does not mark ``waived`` or ``equivalent``,
when a mutant does not build, or when a result differs from the table's. Report:
``build/mutants/report.txt`` (per row the result, the killing test and the seconds it
took; the wall time).

Planted bugs
------------

Each bug below was planted in a scratch copy of the design (``build/plants/<name>``, never
committed) and run against the checks named; the table records which checks caught it. The
copies were taken before the debug and power units were in the cluster. The
crossbar-aging and DMA realignment plants are rows of the mutation table and run with
``make mutants`` on its copy.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - plant
     - change
     - caught by
   * - bypass compare of 4 bits
     - ``nj_core_decode``: the execute-stage bypass compares ``rd[3:0] == rs[3:0]`` (x1 and
       x17 alias)
     - core bench: ``isa_rv32i`` and the nine ``rand_*`` runs (commit trace against the
       model); the other 15 core tests pass. Top level not run.
   * - dropped stream element
     - ``nj_stream_fifo``: a push in a cycle with a pop while two entries are held is dropped
     - stream bench: eight of ten tests (element and write-data values against the bench's
       model, jobs left incomplete); ``stream_perf`` and ``stream_same_cycle_push`` pass.
       Top level not run.
   * - stale bank read
     - ``nj_tech_sram_sp`` (72-bit TCDM arrays only): the read register keeps its value when
       the row equals the previous read's row, even if the row was written in between
     - ``dot_fp64`` at edge_main (seed 7): the bank scoreboard (one read of row 259 of bank 17
       returned zero where 0x138a had been written: the host's read of ``dot_loop_cycles``,
       so ``PERF dot_fp64_loop_cycles`` printed 0). The trace scoreboard, the final-memory
       scoreboard and the host program's result check all passed: the dot product itself
       was exact and the final-memory burst found the row refreshed.
   * - FREP staggering
     - ``nj_fpss_seq``: the stagger index wraps one step early (``stg + 1 == scnt``)
     - FP subsystem bench: all nine ``fpss_*`` tests (FP register writes against the bench's
       model). Top level not run.
   * - crossbar aging
     - ``nj_tcdm_arbiter``: old requests win only above the last winner (aging loses its
       priority over the round-robin pointer); row ``p1`` of the mutation table
       (``end else if (|req_old) begin`` made ``end else if (1'b0) begin``)
     - not caught by the TCDM bench (``tcdm_edge_main_s1``, ``_s2`` pass). Written to catch
       it: ``tcdm_aging`` (aged requests: every grant of a bank while an old request waits
       goes to an old request; the chapter's starvation bound). Against the plant
       (``make mutants``, row ``p1``) ``tcdm_aging`` fails in its directed phase: with port
       0 old below the pointer, bank 0 granted the young port 10 above it (grants against
       the reference model), then the crossbar checker flagged the request the model had
       seen granted. Killed. The planted line is in the prefix form of the grant, which
       only arbiters of more than 16 requesters use (edge_main); at sensor_node's 9 the
       order matrix grants, and its counterpart (the old flags left out of the matrix,
       on a scratch copy) fails ``tcdm_aging_sn`` (the bound arbiter property
       ``a_aged_first``) and the ``tcdm_arbiter_sn`` proof (aged request first, step 2).
   * - DMA realignment
     - ``nj_dma_realign``: the lead beat is taken only when the source offset exceeds the
       destination offset by two or more bytes (``p_d.lead = (d < a);`` made ``p_d.lead =
       (d + 1'b1 < a);``); row ``p2`` of the mutation table, run against ``dma_shapes`` and
       ``dma_align``
     - DMA bench (``make mutants``, row ``p2``): ``dma_shapes`` fails in its first batch
       (destination bytes against the reference copy). Killed.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof of ``dv/formal/`` (one ``.sby`` file each, four
at a time, ``FORMAL_JOBS``) and prints ``PASS`` or ``FAILED`` with the wall time of each;
logs and counterexample traces are in ``build/formal/<proof>/``. CI runs it (``.ci/run``).

Method. Each proved block has a properties module ``nj_<block>_formal_props`` in the unit's
assertion folder (``dv/assert/<unit>/``). It holds the auxiliary state (shadow counts from
the handshakes, a tracked element or requester) and the properties twice, side by side:
under ``FORMAL`` as immediate assertions, which is what the Yosys front end
(``read_slang``) proves, otherwise as concurrent assertions. The simulations bind the same
module to every instance of the block (``nj_<unit>_formal_bind.sv``, listed in the unit's
``assert.f``, so the unit benches that read that list and both cluster builds run them).
The proof harness (``dv/formal/nj_<block>_formal.sv``) instantiates the block unchanged with
free inputs, asserts reset in the first cycle (and lets it come back at any time) and
instantiates the properties module on the block's ports and internal state. Interface rules
of the block's neighbours are written once in the properties module: assumptions in the
proof, assertions in simulation, so every simulation checks that the environment the proof
assumed is the one the cluster gives. Tracked elements follow the usual method: the proof
picks an arbitrary element (a free input or a free constant) and follows it with the number
of elements ahead of it; simulation tracks every element in turn. Data widths in the proofs
are small (2 to 8 bits): the cells pass data through without looking at it. Two harnesses
keep their properties inline: ``nj_rr_arbiter_formal`` (concurrent forms for ``tb_common``)
and ``nj_tcdm_xbar_formal``, whose bound the crossbar checker ``nj_tcdm_xbar_checker``
asserts in simulation (with hold cycles and scrub accesses). The FP subsystem's three
harnesses (``nj_fpss_lsu_formal``, ``nj_fpss_sync_formal``, ``nj_fpss_hazard_formal``) also
keep their properties inline, with concurrent forms beside the immediate ones; no unit bench
or cluster build instantiates them (the environment rules they assume are partly asserted
by ``nj_fpss_checker``, below). The write-back, FPU request register and FP CSR harnesses
(``nj_fpss_wb_formal``, ``nj_fpss_fpu_req_formal``, ``nj_fpss_csr_formal``) are written the
same way; the CSR harness compares the block with a reference model of its registers
written from the chapters. The harness of the narrow master's and DMA manager's SoC-face
drain (``nj_axi_face_drain_formal``) keeps its properties inline too, concurrent forms beside
the immediate ones; no unit bench or cluster build instantiates it (the drain's bound checker
``nj_axi_face_drain_checker`` asserts a part of them in every simulation). The host slave's
SoC-face drain's harness (``nj_axi_sub_face_drain_formal``) keeps its properties and lemmas
inline as immediate assertions only, on its own model of the unit's tables, W register and
kept answers from the handshakes; the concurrent forms of the properties are the bound
checker's (``nj_axi_sub_face_drain_checker``, bound by ``nj_axi_bind``), written with the
checker's own model, and run in the unit bench and both cluster builds; the lemmas (FIFO
pointers, kept answers, the work left of a drain) have no simulation form. The power host
gate's
properties are its bound checker's (``nj_power_host_gate_checker``, bound by
``nj_power_bind``), which holds both forms; its harness instantiates the checker on the
gate's ports and its two channel block registers (by hierarchical reference). The bank's
SECDED properties
(``nj_tcdm_bank_ecc_formal_props``) need the written word of the row being read: in the
proof it is a free input, in simulation the bank checker ``nj_tcdm_bank_checker`` keeps a
shadow of the data word of every SRAM write (zero for initialization, unknown after an
MBIST write, not reset, as the array is not) and instantiates the properties module on
every decoded read of a known row, and the code-word property on every pipeline write;
the error pattern is the SRAM's output XOR the code word of that data word, so injected
errors and the SRAM model's ``inject_flip`` are both checked. The bank's control
properties (``nj_tcdm_bank_formal_props``) follow one row in the proof (``TrackAll`` 0) and
every row in simulation, where the bank checker instantiates them on every bank; there a
row's value is unknown until the initialization or a full write, and again after an MBIST
write or an uncorrectable read, and the crossbar's rules are assertions. The bank's proof
harness reads a formal model of the SRAM wrapper (``dv/formal/models/nj_tech_sram_sp.sv``,
the wrapper's ports and timing, one stored row) instead of the behavioural model. The AXI-to-TCDM adapter's properties module holds three groups, one proof each
(``ProofGroup``); simulation asserts all three, and the third group's lemmas
(``nj_axi_to_tcdm_formal_lemmas``, bound beside it by ``nj_axi_formal_bind``). The
interconnect's properties module (``nj_axi_interconnect_formal_props``) holds eight groups,
one proof each, on ``nj_axi_interconnect`` as it is built (three managers, four subordinate
ports and the internal error subordinate: the module has no smaller parameterization; the
configuration only moves the cluster window, sensor_node's in the harness); its lemmas are
part of the groups. Three groups need fields the interconnect moves without looking at
them to carry tags: the harness puts each subordinate's index in R data bits [3:1]
(``axi_ic_rsp``), the manager index in W data bits [1:0] and the manager's AW count in AW
``{cache[0], qos}`` (``axi_ic_wdata``, ``axi_ic_worder``, ``axi_ic_wcount``); those
properties have no simulation form, the others are asserted in simulation
(``nj_axi_formal_bind``, each next B
and R beat tracked). The wide payloads stay in the proofs; the k-induction proofs do not
depend on their width. The error subordinate has its own harness and properties module
(``nj_axi_err_sub_formal``, ``nj_axi_err_sub_formal_props``, also bound in simulation);
the response and W proofs cut it out of the interconnect (Yosys ``cutpoint`` on its cells:
its outputs are free) and assume of it the rules its own proof and the write proof show.
The sequencer's properties module (``nj_fpss_seq_formal_props``) instantiates a reference
of the FREP semantics (``dv/formal/models/nj_fpss_seq_ref.sv``) that follows the popped
offload stream and names the next S0 output; it keeps the data of one body entry, picked
at its pop (the proof's free choice, in simulation a pseudo-random pick whenever none is
kept), so the data of every output is checked in the proof. The lemmas that make the
proof 2-inductive (the reference's loop records, replay position, discard counts and
stream position against the sequencer's registers, the tracked entry in its ring slot)
are in the harness only; with its parameter ``Lemmas`` at 0 the harness asserts the
properties alone, as in the planted-fault runs.

Synchronizers with metastability. The ``_meta`` proofs of the CDC FIFO and the
``axi_cdc_bridge_*`` proofs read a formal model of the synchronizer wrapper
(``dv/formal/nj_tech_sync.sv``, module ``nj_tech_sync``, listed in their ``.sby`` files in
place of ``rtl/tech/nj_tech_sync.sv``; the RTL is unchanged). Its first stage may resolve
late: when its input changed in the solver step just before a clock edge (inside the
flop's setup and hold window), a free choice per bit and per edge samples the old value,
so the new value enters the chain one cycle late; an earlier change is settled and
sampled as it is. The reset synchronizers' release may so come a cycle late too. With
free clocks every placement of a source edge against a sampling edge occurs, and a
source flop changes at most every second step (one edge per period), so at a sampling
edge only the bits of one source cycle are uncertain: one bit of a gray pointer, every
changing bit of a binary one. The one-step history comes from a helper on the global
clock of the multiclock model (``nj_formal_meta_sample``, read by Yosys's own front end,
``read_verilog -formal``; ``read_slang`` has no global clock). A coarser model, in which
every bit that changed at any time since the previous destination edge may come late (a
first stage that may take the previous edge's input), was run once as an experiment on
``cdc_fifo_d4_meta`` (scratch copy, not committed): with it the safety properties still
hold (no overflow or underflow, tracked order and data; abc pdr, 113 s), but a pointer
changing at a sampling edge can then be late at that edge and at the next one, so the
head element is presented four edges after its push and the three-edge bound fails (step
14). It also combines bits of two source cycles when the writer's clock is the faster
one, which the SDC's skew bound on the gray pointer paths (AXI chapter) excludes.

Handshake and level synchronizers. The ``cdc_handshake`` and ``cdc_sync_*`` proofs read the
same synchronizer model. Their harnesses (``nj_cdc_handshake_formal``,
``nj_cdc_sync_formal``) keep their properties inline, both forms side by side, and
``tb_common`` runs them with random inputs on two clocks (``tb_common_props``). The
handshake harness counts accepted payloads in the source domain and taken ones in the
destination domain, keeps the last accepted payload, and per phase of the four-phase
protocol counts the edges of the receiving clock since the level that opened the phase
changed. The level synchronizer's harness drives each input bit from a flop on its own free
clock (an asynchronous level that may change at any time, at most once per two solver
steps) and counts per bit the ``clk_i`` edges since the input last changed, from a
"changed since the last edge" flag (set by a toggle in the input's domain, cleared by one
at each edge, so no number of changes between two edges goes unseen).
Contract models of the CDC FIFO. The DMA CDC bridge's crossing proofs
(``dma_cdc_bridge_em``, ``_sn``) read ``dv/formal/models/nj_cdc_fifo.sv`` (module
``nj_cdc_fifo``, the RTL's parameters and ports) in place of the RTL FIFO. Its ready, valid
and read data are free in every solver step (one ``nj_formal_anyseq`` per bit, read by
``read_verilog -formal``: ``read_slang`` drives an unassigned variable with x, and each use
of that x may later take its own value), constrained by the six properties of
``nj_cdc_fifo_formal_props`` restated as assumptions on the model's own ports with the same
auxiliary state, and the read data is the tracked element whenever that is at the head and
presented. The tracked element is picked by the harness's ``track_i`` (an upward reference),
so the harness's properties on the bridge's faces follow the same element. The model
guarantees what the ``cdc_fifo_*`` proofs prove and nothing more (not, for example, that a
valid is held until ready: the flags proofs show that of the RTL FIFOs, assuming only no
overflow and no underflow of each). Those proofs run at depth 4 and 8 (the ``PortFlags`` and
``DstHeadReg`` variant at 4); the bridge's FIFOs have 8 entries (AW, W, AR, B) and 16 (R),
all with ``PortFlags``, so the model's edge bounds, like the properties', are four edges
(its ``SyncEdges`` follows its ``PortFlags``). The FIFO's logic is the same at every depth
(pointers of ``$clog2(Depth) + 1`` bits, the full flag from the two top gray bits), and the
contract relies on that for depth 16 and for the port variant at 8. Payload stability on the
SoC face is not a property of the crossing proofs (the model's data is free except for the
tracked beat; the tracked-payload property, which holds for every beat, implies it); the
flags proofs prove it of the RTL FIFOs. The lemmas make both groups k-inductive at depth 3
and 4. Without them abc pdr had proved none of the crossing group's 30 properties after 45 s
at sensor_node, and on the RTL FIFOs the AW channel alone (no overflow, no underflow and
valid held, proved instead of assumed) took 92 s of CPU.

.. list-table::
   :header-rows: 1
   :widths: 18 40 16 26

   * - proof (``dv/formal/``)
     - block and properties
     - engine, depth
     - assumptions, abstractions
   * - ``tcdm_arbiter_em``, ``tcdm_arbiter_sn``
     - ``nj_tcdm_arbiter`` with 41 and 9 requesters: grant one-hot or zero, only to a
       requester, present with any request, ``gnt_idx_o`` matching; while an aged request
       (old flag, as the arbiter registers it) is present the grant goes to an aged one; an
       aged request that stays requested is granted after at most ``NumReq - 1`` grants to
       others (cycles without any request, the bank held, neither count nor end the wait)
     - 41: k-induction (smtbmc yices, depth 2); 9: abc pdr; unbounded
     - none: requests and old flags free. One requester tracked (free constant); two
       lemmas (the priority mask is the set above one index; passes plus requesters ahead
       in round-robin order stay below ``NumReq``) make the bound 2-inductive
   * - ``tcdm_xbar_sn``
     - ``nj_tcdm_xbar``, 9 ports (sensor_node), ``AgeThreshold`` 8, 2 banks: a request waits
       at most the TCDM chapter's bound ``AgeThreshold + 2 + 3 * (P - 1)`` = 34 cycles from
       its first cycle to its grant
     - abc pdr, unbounded
     - tracked port keeps its request until granted, others free; a bank is busy only in
       the two cycles after its grant (merge hold); no ``hold_i``, no scrub (the chapter
       excludes both). Two banks instead of eight: each bank arbitrates alone and a port
       asks one bank at a time. Not run at 41 ports or eight banks (below)
   * - ``fifo_d3``, ``fifo_d3_ft``, ``fifo_d4``, ``fifo_d4_ft``
     - ``nj_fifo``, depth 3 (not a power of two) and 4, fall-through off and on: count
       within ``[0, Depth]`` and equal to the handshakes' level, ``push_ready_o`` exactly
       while not full (no overflow), ``pop_valid_o`` only with an element (no underflow),
       fall-through presentation, order and data of a tracked element
     - abc pdr, unbounded
     - none; pops in flush cycles included
   * - ``cdc_fifo_d4``, ``cdc_fifo_d8``, ``cdc_fifo_d4_port``
     - ``nj_cdc_fifo``, depth 4 and 8 (``cdc_fifo_d4_port``: depth 4 with ``PortFlags`` and
       ``DstHeadReg``, as in the DMA's CDC bridge): the true level (source pushes minus
       destination pops) never above ``Depth`` (no overflow), ``dst_valid_o`` only while
       above zero (no underflow), order and data of a tracked element; flags never wrong
       for long: the tracked element, at the head and pushed three destination edges
       ago (counted from the first edge that sees it), is presented, and ``src_ready_o``
       is high once the pop count has been the same at three source edges, unless that
       count leaves the FIFO full; with ``PortFlags`` four edges each (the flag flop loads
       the compare at the edge after the last synchronizer stage)
     - abc pdr, ``multiclock on``, unbounded
     - two free clocks (any order and ratio of edges). Both domain resets from one free pin
       through an ``nj_rst_sync`` each, as in the cluster (asserted at once, released on
       each clock). Synchronizer flops are the tech wrapper's plain flops
   * - ``cdc_fifo_d4_meta``, ``cdc_fifo_d8_meta``, ``cdc_fifo_d4_port_meta``
     - the same three FIFOs and properties with synchronizers that may resolve late (above):
       the gray pointers keep the flags safe (no loss, duplication or reordering, full and
       empty never wrong) and the three-edge bounds (four with ``PortFlags``) hold with the
       late cycle. The ``PortFlags`` bounds are tight: with three edges for the valid bound
       ``cdc_fifo_d4_port_meta`` fails at step 12, for the ready bound at step 21 (a first
       stage resolving late, then two stages and the flag flop); with plain synchronizer
       flops (``cdc_fifo_d4_port``) three edges hold
     - abc pdr, ``multiclock on``, unbounded
     - as above; the synchronizers (pointers and reset release) are the formal model
       ``dv/formal/nj_tech_sync.sv``
   * - ``axi_cdc_bridge_aw``, ``_w``, ``_ar``, ``_b``, ``_r``
     - ``nj_axi_cdc_bridge`` with ``Depth`` and ``RDepth`` 8 (the host slave's and the narrow
       master's instances, same in both configurations), one proof per channel (harness
       parameter ``Channels``): on the manager face (destination clock) AW, W and AR, on
       the subordinate face (source clock) B and R: valid held until ready with a stable
       payload, also between edges (AXI4 handshake process), and low while the face's
       reset is asserted (``nj_axi_cdc_bridge_formal_props``); per channel on the bridge's
       ports the ``nj_cdc_fifo`` properties above: no beat created or lost, order and
       payload of a tracked beat, head presented and ready back within three edges
     - abc pdr, ``multiclock on``, unbounded
     - two free clocks, synchronizers with metastability, both domain resets from one pin
       through an ``nj_rst_sync`` each, asserted together as the AXI chapter requires
       (released on each clock, possibly a cycle late). No interface rule assumed: every
       request and response field free. Data abstraction: the bridge carries the whole
       ``nj_pkg`` payloads, the properties see the first and last bit of each payload
       (every bit takes the same path through the storage)
   * - ``cdc_handshake``
     - ``nj_cdc_handshake`` (both crossings of ``nj_debug_dmi``), 41-bit payload (the width
       of ``nj_dmi_req_t``): at most one payload open (none overwritten or lost);
       ``dst_valid_o`` only while one is open (none created or presented twice), with
       that payload, held until ``dst_ready_i`` with a stable payload, also between
       edges; ``src_ready_o`` only once the payload was taken and the destination's
       acknowledge and request synchronizer are back to idle (all four phases done), so
       the payload register, which holds the open payload, changes only while the
       destination cannot sample it; ``dst_valid_o`` and the acknowledge low in the
       destination's reset. Phase bounds in edges of the receiving clock: request to
       ``dst_valid_o`` 3 destination edges, acknowledge to request low 4 source edges,
       request low to acknowledge low 4 destination edges, acknowledge low to
       ``src_ready_o`` 3 source edges (each phase reaches one edge less: covers)
     - abc pdr, ``multiclock on``, unbounded; covers ``cdc_handshake_cover`` (smtbmc
       yices, 40 steps)
     - two free clocks, synchronizers with metastability, both domain resets from one pin
       through an ``nj_rst_sync`` each: the crossing's resets are the power-on resets
       (debug chapter), which the integration chapter asserts together; a reset of one
       side alone is not covered (findings). Inputs free, no interface rule. The cell
       stores and forwards its payload bit by bit: the 34-bit response crossing is the
       same logic with fewer bits, and with free clocks the direction does not matter
   * - ``cdc_sync_w1_hold``, ``cdc_sync_w9``, ``cdc_sync_w3_rv5``
     - ``nj_cdc_sync``: every bit at its reset value while the reset is asserted and equal
       to its input once that has been stable for 3 ``clk_i`` edges (2 edges are not
       enough: cover). ``cdc_sync_w1_hold`` (Width 1, reset 0: QREQn in ``nj_power``):
       with every input level held across at least two ``clk_i`` edges, no level lost or
       added (the input's changes seen at the edges, from the reset value, and the
       output's changes differ by at most one, and by none once the input is stable for 3
       edges). ``cdc_sync_w9``: Width 9, reset 0 (edge_main's two level synchronizers);
       ``cdc_sync_w3_rv5``: Width 3 (sensor_node's), reset ``3'b101`` (per-bit reset
       values; every instance has 0)
     - abc pdr, ``multiclock on``, unbounded; covers ``cdc_sync_cover`` (smtbmc yices,
       40 steps)
     - each input bit from a flop on its own free clock with free values; the reset from
       a pin through an ``nj_rst_sync`` on ``clk_i``; synchronizers with metastability.
       ``cdc_sync_w1_hold`` assumes each level held across two edges out of reset (QREQn
       is held by the Q-channel handshake; the integration chapter limits ``rtc_i`` to
       ``clk_i``/4); held across one edge, a level sampled late at that edge is lost
       (the lag property fails at step 14 with ``MinHold`` 1)
   * - ``dma_cdc_bridge_em``, ``dma_cdc_bridge_sn``
     - ``nj_dma_cdc_bridge`` as ``nj_dma`` builds it (``Depth`` 8, ``RDepth`` 16) at
       ``DataWidth`` 512 and 128, every ``nj_cdc_fifo`` read as its contract model (below):
       per channel on the bridge's two faces the ``nj_cdc_fifo`` properties above with
       ``PortFlags`` (no beat created or lost, order and payload of a tracked beat, head
       presented and ready back within four edges of the receiving face's clock), so the
       channel packing and the clock and reset of every FIFO are what is proved; lemmas:
       the faces' auxiliary state (counts, tracked beat, edge ages) equals each model's,
       the reset synchronizers release by shifting ones in
     - k-induction (smtbmc yices, depth 3), ``multiclock on``, unbounded
     - two free clocks, both domain resets from one pin through an ``nj_rst_sync`` each
       (asserted together, as the AXI chapter and the integration guide require), every
       input free. Contract models instead of the FIFOs; data abstraction: the properties
       see the first and last bit of every field the bridge packs or unpacks (W data,
       strobes, last; R ID, data, response, last), of AW and AR, and all of B
   * - ``dma_cdc_bridge_flags_em``, ``dma_cdc_bridge_flags_sn``
     - the same bridge with its RTL FIFOs: every face valid and ready (``aw_ready_o``,
       ``w_ready_o``, ``ar_ready_o``, ``b_valid_o``, ``r_valid_o`` and the five on the SoC
       face) equals the flag flop its FIFO pushes or pops with (``PortFlags``), and the
       FIFO's push and pop are the face handshakes (so the handshake a neighbour sees is
       the FIFO's push or pop); no flag changes in a solver step in which its own
       clock is low (other-domain edges and input changes come in such steps, so it is a
       function of its own domain's flops alone); B and R valid low while the cluster reset
       is asserted, AW, W and AR valid while the SoC reset is; every destination valid held
       until ready with a stable payload, in every step (AXI4 handshake process).
       Structural check in the ``.sby`` script before the proof, on the flattened bridge:
       the fan-in cone of each of the ten flags, through logic up to flops, is its FIFO's
       flag flop alone (no logic cell, no port, no other flop), clocked by the face's clock,
       so the flag cannot glitch and has one clock
     - k-induction (smtbmc yices, depth 4), ``multiclock on``, unbounded
     - as above, synchronizers with metastability (``dv/formal/nj_tech_sync.sv``); no
       overflow or underflow assumed on each FIFO's ports (``nj_cdc_fifo_formal_props``'
       first two properties, proved by the ``cdc_fifo_*`` proofs). Lemmas: gray pointers
       follow the binary pointers, which count the port handshakes; each flag flop holds
       its compare of the own pointer against the synchronized pointer of its last edge
       (kept by the harness); that write pointer and the two stages of the synchronized
       write pointer lie, in that order, between the read and the write pointer; the read
       pointer is 0 while the source is in reset
   * - ``stream_credit_em``, ``stream_credit_sn``
     - ``nj_stream`` (FIFO depth 4 and 2): reads in flight (request register and grant
       record, not dropped) plus FIFO entries never above the depth, i.e. the credits in use
       never exceed the free entries; the unit's own count ``rd_used`` within the depth in
       read mode, no read in flight in write mode; a read loaded only with a free credit;
       every read response finds a free entry (no response without a credit)
     - abc pdr, unbounded
     - pops only with ``rd_valid_o``, reservations only with ``wr_ready_o``, pushes only
       into reserved slots, grants only for presented requests; no reservation while a read
       job has elements left (see findings). Any configuration access, launch and flush
   * - ``dma_axi_rd_em``, ``dma_axi_rd_sn``
     - ``nj_dma_axi_rd`` (the count of its ``nj_dma_ax_issue``), ``MaxReads`` 16 and 4:
       outstanding read bursts within ``[0, MaxReads]`` (no decrement at zero, no
       increment at the maximum) and equal to the ARs issued and not completed by their
       last R beat
     - abc pdr, unbounded
     - R only for an accepted AR; ``rlast`` where the burst's beat count ends
   * - ``dma_axi_wr_em``, ``dma_axi_wr_sn``
     - ``nj_dma_axi_wr`` (the count of its ``nj_dma_ax_issue``), ``MaxWrites`` 8 and 4:
       write bursts awaiting B within ``[0, MaxWrites]`` and equal to the AWs issued and
       not answered
     - abc pdr, unbounded
     - B only for an accepted AW
   * - ``dma_lane``
     - ``nj_dma_lane`` (response FIFO depth 4 in both configurations): credits plus reads
       in flight equal the depth, credits within ``[0, 4]``, a read taken only with a
       credit, every read response finds room in the response FIFO
     - abc pdr, unbounded
     - none: requests, grants, kills and the response ready free
   * - ``core_scoreboard``
     - ``nj_core_scoreboard``, ``Depth`` 8 (both configurations): the count equals the
       number of busy registers and stays within ``[0, 8]`` (no release with nothing
       outstanding), ``full_o`` and ``empty_o`` follow it, x0 never busy
     - k-induction (smtbmc yices, depth 4), unbounded
     - the core's rules: no allocation while full, allocation only of a register that is
       not busy or released in the same cycle (WAW stall), release only of a busy register
   * - ``fpss_lsu_em``, ``fpss_lsu_sn``
     - ``nj_fpss_lsu``, ``Flen`` 64 and 32: the unit holds exactly the accesses accepted and
       not granted (at most two; ``ready_o`` exactly while fewer, ``tcdm_req_valid_o`` while
       any, ``idle_o`` exactly when none is queued and no grant of the last three cycles
       awaits its completion); a request not granted is presented again with the same
       payload; one completion (``caq_pop_o``, with any write-back or error) exactly three
       cycles after each grant and none otherwise. A tracked access is requested behind
       exactly the accesses ahead of it with its word address ``addr[18:3]``, ``we``, byte
       enables (``8'hff``, or ``8'h0f``/``8'hf0`` by ``addr[2]``), write data (FP32
       replicated), hart and no AMO; three cycles after its grant a load writes its ``rd``
       once with the response word (FP64) or the half ``addr[2]`` selects (FP32: upper half
       all ones when ``box_i`` was set, at ``Flen`` 64), or on an error writes nothing and
       raises ``ld_err_o`` and ``pend_clr_o``; a store raises ``st_err_o`` on an error only;
       ``caq_pop_o`` pulses once. While every request has been granted in its first cycle,
       ``ready_o`` stays high and an accepted access is presented in the next cycle (one
       access per cycle, completion four cycles after acceptance)
     - abc pdr, unbounded
     - none: accesses (valid without ready included, FP64 accesses at ``Flen`` 32 too),
       grants (also without a request) and response data and error free; the TCDM rule
       (response two cycles after its grant, in order) decides which access a response
       belongs to. Full address and data widths (32 and 64 bits)
   * - ``fpss_sync``
     - ``nj_fpss_sync`` (no parameter: one proof for both configurations): FPU integer
       results in flight never above two and equal to the rd queue's count; no push into
       the full rd queue or sync buffer; results held plus results in flight equal the
       issue stage's slots in use (at most two); ``sync_valid_o`` only with a held result,
       held with a stable payload until ``sync_ready_i``; a tracked result (FPU result or
       local ``fmv.x.w``, CSR read or discard response) reaches the core once, behind
       exactly the results issued before it, with its own ``rd``, data and ``discard``
       (an FPU result's ``rd`` is the queue head at its write-back), one cycle after it
       entered the buffer if nothing is ahead of it
     - abc pdr, unbounded
     - the issue stage's rules (rule 5, its ``sync_used`` counter): no FPU integer
       destination and local result in one cycle; either only while the slots in use,
       without this cycle's pop, are below two; a local result only with no integer result
       in flight; an FPU integer result only with one in flight (``nj_fpss_checker``'s
       ``a_int_result_counted``); the write-back's ``rd`` from ``int_rd_head_o``, as
       ``nj_fpss_wb`` drives it; the core's ready free
   * - ``fpss_hazard``
     - ``nj_fpss_hazard``, one FP register followed (a free constant): its pending bit is
       set exactly while a writer of it is in flight (from the cycle after the set to the
       cycle after the last write or drop; a set beside a clear leaves it set; an
       overtaking set keeps it over the overtaken writer's port-A write); a port-A write
       of it is effective (``clr_a_eff_o``) exactly when no other writer remains, and
       reported overtaken (``clr_a_skip_o``) exactly when the overtaking one does
     - abc pdr, unbounded
     - the issue stage's WAW rule (rule 2): a writer issues only with none in flight, or
       with the one in flight completing in the same cycle, or with ``set_skip_i`` while
       the one in flight does not complete now and completes on port A in the next cycle
       (late forwarding); ``set_skip_i`` only with ``set_i``; clears only of a register
       with a writer in flight, not on both ports at once (for writes
       ``a_wb_ports_distinct``)
   * - ``fpss_wb_em``, ``fpss_wb_sn``
     - ``nj_fpss_wb``, ``Flen`` 64 with 3 streams and ``Flen`` 32 with 2: every FPU result
       goes to exactly the destination its tag names and nowhere else (port A with
       ``tag[4:0]`` and the result NaN-boxed per ``tag[7]``, ``Flen`` bits; the push
       strobe and data of stream ``tag[1:0]`` only; the sync path with ``int_rd_i`` and
       result bits [31:0], ``discard`` 0; nothing for ``DestNone``) and its flags to
       ``fflags`` in the same cycle; the trace queue never overflows (``trace_overflow_o``
       never high), shows a record only while it holds one and one in every cycle while
       it holds one; a tracked record (port A or B; port B behind port A in one cycle) is
       shown once, behind exactly the records written before it, with its ``rd`` and data
       (64 bits, the upper half all ones at ``Flen`` 32, also with no record). Lemmas: the
       queue's pointers are its count apart, records held plus writers owed at most one
       above the bound; the tracked record waits in the entry it was written to, the
       records ahead of it between the read pointer and that entry
     - k-induction (smtbmc yices, depth 4), unbounded
     - the FPU's push strobes are its register of "valid and the tag names stream
       ``s``" (``nj_fpu_checker``'s ``a_strm_push``); a stream tag names a stream below
       ``NumStreams``; S0 issues at most one FP register writer per cycle, each port-A or
       port-B write is of one issued in an earlier cycle, and at most 8 are issued and not
       written (``MaxOwed``; with 9 the queue can overflow, below). That bound is not a
       rule of the issue stage (known issues)
   * - ``fpss_fpu_req``
     - ``nj_fpss_fpu_req`` (no parameter: one proof for both configurations): S1 is valid
       from a load while ``free_o`` until the FPU takes it (``free_o`` exactly while S1 is
       empty or taken) and presents the loaded request and modes; an operand forwarded in
       a cycle the FPU did not take it is replaced by the forwarded value (the FPU result
       as the register file holds it, boxed per mode bit 0, unboxed per mode bit 1 with the
       canonical NaN for an improperly boxed value) and its flag cleared; a forward flag
       is at the FPU input exactly in the cycle after a load with it, while a pipelined
       FP-destination operation accepted four cycles earlier is on the FPU output; the
       forwarding record names exactly the pipelined FP-destination operations accepted
       three cycles earlier, with their ``rd`` and box; ``inflight_o`` equals S1 valid
       plus the operations accepted and not returned, ``clk_en_o`` exactly when it is not
       zero
     - abc pdr, unbounded
     - S0 sets a forward flag only while the forwarding record is valid (issue stage rule
       1); the FPU returns a pipelined operation exactly four cycles after accepting it,
       returns results only of accepted operations and accepts while fewer than 14 are
       outstanding (``MaxFpuOps``, above what the FPU's credits allow; the count has 4
       bits); S0's loads (also while S1 is not free), requests, modes, the FPU's ready and
       its other results free
   * - ``fpss_csr``
     - ``nj_fpss_csr`` (no parameter: one proof for both configurations) against a
       reference model in the harness, written from the FP subsystem chapter (FP CSRs,
       Abort) and the custom instruction chapter (``nj_ssr``, ``nj_fpstat``):
       ``csr_rdata_o`` is the addressed CSR's old value (``fflags``, ``frm``, ``fcsr``,
       ``nj_ssr``, ``nj_fpstat`` with ``ABORT`` reading 0; 0 for any other number);
       ``csrrw``/``csrrs``/``csrrc`` written at the end of the cycle, nothing without
       ``csr_write_i``; ``fflags`` ORs the result flags (after a same-cycle write); a
       software abort, a stream error, a load error and a rising edge of ``dbg_abort_i``
       give ``abort_o`` in that cycle (``abort_ext_o`` for the last two) and ``ABORTED``
       with ``CAUSE`` in the next (stream 2 before load 3 before debug 4 before the written
       CAUSE or 1: the chapters do not order simultaneous sources, the model takes the
       RTL's order); the flush pulse one cycle after the first cycle after an abort with
       ``fpu_empty_i``, and one cycle after a write that clears ``nj_ssr`` bit 0;
       ``flush_pending_o`` from the abort to the pulse; ``bus_err_o`` set by an FP load,
       store or stream write error and kept, cleared by an ``nj_fpstat`` write with bit 1
       zero unless an error arrives in that cycle; ``stream_clk_en_o`` exactly while
       ``nj_ssr`` is set or a flush is pending
     - abc pdr, unbounded
     - none beyond a CSR funct3 with an access (low bits 01, 10 or 11): accesses of any
       number in any cycle (also with operations in flight), flags, errors, ``fpu_empty_i``
       and ``dbg_abort_i`` free
   * - ``fpss_seq_em``, ``fpss_seq_sn``
     - ``nj_fpss_seq`` with 16 and 4 ring entries (edge_main, sensor_node; input queue 8)
       against a reference of the FREP semantics (``dv/formal/models/nj_fpss_seq_ref.sv``,
       written from the custom instruction and FP subsystem chapters): the S0 outputs are
       the expansion of the popped stream, each plain entry once, unstaggered, in its pop
       cycle and only with no loop registered; an ``frep.o`` body of ``blen + 1`` entries
       whole per pass, an ``frep.i`` body entry by entry, ``op_a + 1`` repetitions each,
       the fields of ``smsk`` advanced by ``i mod (scnt + 1)`` (checked by the data of an
       arbitrary tracked body entry, so every output is checked, first pass from the queue
       and later ones from the ring); a capture cut by a CSR access keeps its captured
       entries (outer mode: the current pass only) or leaves if all have issued; at most
       two loops; no pop of an empty queue; nothing popped or issued in an abort cycle, the
       loop table empty after it; then exactly the entries of the chapter's two discard
       counts discarded (queue part: the queue after the cycle's push; body part: the rest
       of the body being captured, or what an earlier discard still owes; each removal
       counts against both; an ``frep`` among them raises the body part to its
       ``blen + 1``; the core's abort request at the head while the body part exceeds the
       queue part ends the body part), those with an integer result to S0 with
       ``s0_discard_o`` in their pop cycle, the others silently, and the entries after them
       executed normally; the counts against the offload stream (``p_disc_body``): outside
       a capture, with the queue part done, the body part is exactly the body entries still
       to come, or zero with a cut capture's abort request at the head;
       ``s0_valid_o`` only with ``s0_ready_i`` (it is a load strobe, so a valid is always
       taken); ``idle_o`` exactly while no loop is registered and no discard is pending.
       Progress (as a zero-latency safety property): in a cycle without abort, with
       ``s0_ready_i`` and work (a discard, a plain entry or ``frep`` with no loop, or the
       head loop's next entry captured or at the queue head) the sequencer issues, pops or
       cuts a capture, and the head loop's captured next entry issues (no bubble, also from
       one loop to the next); body entries, discarded entries without integer result and an
       ``frep`` with a free record and ring room are popped whatever ``s0_ready_i``
     - k-induction (smtbmc bitwuzla, depth 2), unbounded; 42 lemma assertions tie the
       reference's loop records, replay position, discard counts and tracked entry to the
       sequencer's registers and ring
     - the input queue as ``nj_fifo`` presents it (head stable until popped, no push while
       full), not the FIFO itself (``fifo_*`` proofs); the core's offload rules: the
       ``blen + 1`` entries after ``frep`` are body instructions (no ``frep``, no CSR
       access, no integer result) or end at a CSR access without result (the core's abort
       request), ``blen + 1`` at most the ring size. Iteration counts (32 bits, the
       architecture's limit), ``op_a``, every other field, ``abort_i`` (any cycle) and
       ``s0_ready_i`` free; reset at any time. Properties module
       ``nj_fpss_seq_formal_props`` (``dv/assert/fpss``), bound to every sequencer in
       simulation (``nj_fpss_formal_bind``); the lemmas are the harness's (proof only)
   * - ``power_qch_em``, ``power_qch_sn``
     - ``nj_power``: QACCEPTn and QDENY low during reset (Q-Channel interface, device
       reset); the triple QREQn, QACCEPTn, QDENY is always one of the six states of
       the AMBA Low Power Interface Specification (Q-Channel interface: handshake states
       RUN, REQUEST, STOPPED, EXIT, DENIED, CONTINUE) and changes only along its
       transitions, one signal at a time, from the triple of the last reset cycle on;
       the triple stays EXIT for at most 4 cycles (QACCEPTn rises at most 4 cycles after
       QREQn, out of reset too)
     - abc pdr, unbounded
     - the controller lowers QREQn only in RUN and raises it only in STOPPED or DENIED,
       either level and free in reset; reset asserted in the first cycle and free later;
       every quiesce condition free; QREQn sampled on the cluster clock (the
       device sees it only through its synchronizer); ``soc_clk_i`` tied to ``clk_i`` (the
       SoC domain forms QACTIVE only, which no property reads)
   * - ``power_host_gate``
     - ``nj_power_host_gate`` (``MaxWOwed`` 19 and a 5-bit count, as instantiated):
       downstream AW, AR and W
       valid held until ready with a stable payload (AXI4 A3.2.1); AW, AR, W, B and R
       handshakes and payloads pass one for one (a handshake on one face exactly in the
       cycle of one on the other, nothing presented downstream that is not presented
       upstream: no beat lost or duplicated); a W beat is presented downstream only while
       the AWs presented downstream outnumber the last W beats passed, counting an AW in
       the first cycle of its presentation (so never before its burst's AW), and passes
       whenever that holds; no AW or AR below a closed channel; ``closed_o`` only with no
       AW or AR presented downstream; closed stays closed while ``stop_i`` is high; one
       cycle after ``stop_i`` is low both channels are open and ``closed_o`` low
     - abc pdr, unbounded
     - upstream AW, AR and W valid held until ready with a stable payload; at most
       ``MaxWOwed`` (19) AWs owing W beats (the interconnect's and the
       input slice's bound; asserted in simulation); ``stop_i``, every payload field and
       every downstream response free;
       reset at any time. ``waiting_o`` is not a property of this proof
   * - ``rr_arbiter``
     - ``nj_rr_arbiter`` with 4 requesters (the older harness, also run by ``tb_common``)
     - abc pdr, unbounded
     - none
   * - ``tcdm_bank_ecc``
     - the TCDM bank's SECDED code, ``nj_ecc_secded_enc`` into ``nj_ecc_secded_dec``
       (the bank's modules): for every data word the encoder's code word is that of the
       TCDM chapter's matrix (built in the properties module from the chapter's rule, not
       from the design's table); for every data word and every error pattern in the 72
       stored bits, no error gives the written word and neither flag; every single-bit error,
       data or check bit, gives the written word, ``single_err_o`` and not
       ``double_err_o``; every double-bit error gives ``double_err_o`` and not
       ``single_err_o``
     - abc pdr, unbounded (no state: one step covers every cycle)
     - none: data and error pattern free; three or more errors unconstrained (SECDED)
   * - ``tcdm_bank_ctrl_sn``, ``tcdm_bank_ctrl_em``
     - ``nj_tcdm_bank`` with its scrub sequencer and AMO unit, 512 rows, 8 banks and 2
       harts (sensor_node) and 32 banks and 8 harts (edge_main), against a reference of the
       TCDM chapter's bank pipeline built from the accepted requests: one response exactly
       two cycles after each accepted request and none otherwise (scrub accesses answer
       nothing), so one per grant, in grant order; ``sc_fail`` as the chapter's LR/SC rules
       give it (reservations set by LR, cleared by the broadcast and by requests that may
       write the row; no reservation or an uncorrectable read fails); ``res_clear_o`` the
       hart of an LR or SC in ``s1``; a merge holds the bank in ``s1`` and ``s2``; every other
       held cycle is a scrub access's issue cycle or a repair's two hold cycles (so a sweep
       read costs the masters one cycle, a repair three), apart from one cycle after a
       disable drops claimed work; pending scrub work issues within
       ``max(SCRUB_WAIT, 1) + 2`` cycles
     - k-induction (smtbmc yices, depth 4), unbounded
     - the crossbar's rules (no request while held, LR, SC and AMOs on a half, the
       broadcast includes the bank's own clear; asserted in simulation);
       requests, class, broadcast, scrub enable and steps free; ``SCRUB_WAIT`` a free
       constant; no initialization, MBIST or injection. Formal SRAM model
       (``dv/formal/models``: one row stored, every other row reads free data). Lemmas:
       the bank's reservation table and the scrub wait count against the reference
   * - ``tcdm_bank_data_sn``, ``tcdm_bank_data_em``
     - the same harness, one followed row (a free constant) into which the harness flips
       any single bit in any cycle in which the row holds no error: every read, LR, SC
       and AMO of the row returns its last written value (full writes at ``s1``; partial
       writes, successful SCs and the eight AMOs merged at ``s3``, from the chapter's merge
       rules written in the properties module), never with ``err``; the stored word is
       always the valid code word of that value plus the flipped bit, so no write but the
       reference's (a scrub repair included) changes the value; a repair writes the row
       only while it holds an error; a master read that corrects the row and queues it
       (entry free) has the error gone within ``max(SCRUB_WAIT, 1) + 7`` cycles
     - k-induction (smtbmc yices, depth 4), unbounded
     - as ``tcdm_bank_ctrl``; the row starts as a valid code word of an arbitrary value;
       the SECDED contract of ``tcdm_bank_ecc`` (a valid code word with at most one
       flipped bit decodes to its data, flagged correctable exactly when a bit is
       flipped) is assumed on the decoder: with the decoder itself in the proof, smtbmc
       (yices) did not finish the third step of a bounded run in 12 minutes. Lemma: the
       due repair waits in the entry or is in ``s1``, ``s2`` or ``s3``
   * - ``axi_to_tcdm_credit``
     - ``nj_axi_to_tcdm`` (R and B FIFOs of 8 in both configurations): R and B valid held
       until ready with a stable payload; R credits plus read beats between the beat
       arbiter and the R FIFO plus R FIFO entries equal 8, likewise B credits, last write
       beats without a B entry and B FIFO entries; credits within ``[0, 8]``; R and B valid
       exactly while their FIFO holds an entry; no push into a full response FIFO
     - abc pdr, unbounded
     - none: every AXI field, valid and ready, the TCDM grant and response free. Data
       abstraction: the properties see R data bit 0 (every bit takes the same path), W
       data and strobes one free bit each
   * - ``axi_to_tcdm_beats``
     - ``nj_axi_to_tcdm``, requests to beats: read (write) beats leave the beat arbiter
       only for an accepted AR (AW); each request's beats carry its ID and last exactly on
       beat ``len + 1``, in request order; each write beat takes one W beat
     - abc pdr, unbounded
     - as ``axi_to_tcdm_credit``; one request tracked (free choice) with the requests
       ahead of it
   * - ``axi_to_tcdm_rsp``
     - ``nj_axi_to_tcdm``, beats to responses: an R (B) only while a taken read (last
       write) beat is unanswered, and it is the oldest such beat, with its ID and last.
       With ``axi_to_tcdm_beats``: R and B only for accepted requests, R last on each
       burst's final beat, one B per AW after its ``len + 1`` W beats, all in request
       order, so in order per ID
     - k-induction (smtbmc yices, depth 3), unbounded
     - as ``axi_to_tcdm_credit``; one taken beat tracked; assumes the properties of
       ``axi_to_tcdm_credit`` (proved on their own). Lemmas
       (``nj_axi_to_tcdm_formal_lemmas``, proved here and asserted in simulation): FIFO
       levels and pointers against the shadow levels, beats in flight against the tag
       stages and request register, and the tracked beat at its place (without them,
       abc pdr had proved none of the group's four properties when stopped after 2.5
       minutes)
   * - ``axi_ic_handshake``
     - ``nj_axi_interconnect``: B and R at every manager port, AW, W and AR at every
       subordinate port (the error subordinate's included) and the error subordinate's B
       and R held until ready with a stable payload, every field
     - k-induction (smtbmc yices, depth 2), unbounded
     - managers' AW, W, AR and the external subordinates' B, R held until ready with a
       stable payload; every field free, full width
   * - ``axi_ic_route``
     - ``nj_axi_interconnect``: an AW or AR at subordinate port s decodes to s by the
       chapter's address map (the host's out-of-window and the DECERR region's to the
       error subordinate, other managers' out-of-window to the external master), its ID's
       manager field names a manager (both entries of every output slice)
     - abc pdr, unbounded
     - as ``axi_ic_handshake``
   * - ``axi_ic_writes``
     - ``nj_axi_interconnect``, writes: a manager's counter equals its transactions at the
       subordinates (AW output slice, at the subordinate, B input slice), all at the
       recorded subordinate (the chapter's ordering rule); the counter within
       ``AxiIcMaxTxn``, a manager port's outstanding writes within
       ``AxiIcMgrPortMaxTxn`` (equal to input slice plus counter plus B output slice), a
       subordinate port's within ``AxiIcSubPortMaxTxn``; no B at a manager port without an
       outstanding write; at most one subordinate presents a B for a manager; the error
       subordinate answers only what it holds
     - k-induction (smtbmc yices, depth 2), unbounded
     - external subordinates give a B only with the ID of a manager that has a write
       outstanding at them (AWs taken minus Bs given, per manager); the lemmas are part of
       the group
   * - ``axi_ic_reads``
     - the same for reads (counter decremented by the last R beat; last R beats counted)
     - k-induction (smtbmc yices, depth 2), unbounded
     - external subordinates give R beats only for a manager with a read outstanding at
       them
   * - ``axi_ic_rsp``
     - ``nj_axi_interconnect``, return path: every B and R beat of a subordinate reaches
       the manager its ID names, in order per subordinate, with the low ID bits, resp (and
       data, last) it had and the manager field cleared (one tracked beat, through its
       input slice and the manager's output slice); responses in flight per manager never
       above the slices' twelve entries and none at a manager that no subordinate gave; R
       beats at a manager contiguous per burst (after a beat without last the next comes
       from the same subordinate)
     - k-induction (smtbmc yices, depth 2), unbounded
     - subordinates' responses free; error subordinate cut out, its R data 0 (proved by
       ``axi_ic_err_sub``); R data tag of the subordinate index
   * - ``axi_ic_wdata``
     - ``nj_axi_interconnect``, write data: no W beat at a subordinate port without a
       granted AW whose last W beat has not passed; AWs owing W data within the routing
       FIFO and the W output slice (at most 10); W entries carry their manager's tag, beats
       after the last ``last`` in a W output slice belong to the routing FIFO's head
     - k-induction (smtbmc yices, depth 2), unbounded
     - as ``axi_ic_writes`` for every subordinate, the error subordinate's outputs free
       under the same rules, and a B only after a W burst of its manager has completed at
       that port (counted with the W tags); assumes the properties of ``axi_ic_writes``
   * - ``axi_ic_worder``
     - ``nj_axi_interconnect``, AW and W order: a tracked AW granted to subordinate s
       reaches s's port behind the AWs granted before it, with its manager field and AW
       number; its W burst at s's port is the one behind the bursts owed before it, every
       beat from its manager, ended by ``last``
     - k-induction (smtbmc yices, depth 2), unbounded
     - as ``axi_ic_wdata``; assumes the properties of ``axi_ic_writes`` and
       ``axi_ic_wdata``
   * - ``axi_ic_wcount``
     - ``nj_axi_interconnect``, W beats: a manager's W beat is taken by one subordinate
       only, the one its writes are outstanding at, with its counter above zero; per
       subordinate and manager, the AWs taken and not answered (AW output slice, at the
       subordinate) equal the routing FIFO entries, the last W beats in the W output slice
       and the bursts completed at the port without a B
     - k-induction (smtbmc bitwuzla, depth 2), unbounded (yices did not finish the
       induction step in 10 minutes)
     - as ``axi_ic_wdata``; assumes the properties of ``axi_ic_writes`` and
       ``axi_ic_wdata``
   * - ``axi_ic_err_sub``
     - ``nj_axi_err_sub``: B and R held until ready with a stable payload; every B and R
       DECERR; W taken only while an AW is held and its B not pending; one B per AW after
       its last W beat, with its ID; ``len + 1`` R beats per AR with its ID, data 0, last
       exactly on the final beat, none without an AR
     - k-induction (smtbmc yices, depth 2), unbounded
     - AW, W, AR held until ready with a stable payload; each AW's W burst ends with last
       on beat ``len + 1``
   * - ``axi_face_drain``
     - ``nj_axi_face_drain`` at ``AxWidth`` 8, ``DataWidth`` 8, ``BWidth`` 2, ``RWidth`` 4,
       ``MaxOpen`` 3, ``MaxWrOpen`` 2: on the SoC face AW, W and AR valid held until ready
       with a stable payload in both modes and across the entry into drain mode; a W beat
       only for an AW presented in an earlier cycle, ``len + 1`` beats per burst with WLAST
       on the last (counted against a harness queue of the presented AWs' lengths, depth
       ``MaxWrOpen + 1``), at most ``MaxWrOpen`` accepted AWs owing W. Normal mode: every
       channel passes unchanged, AW held off only while ``MaxWrOpen`` accepted AWs owe W, a
       W beat whenever an AW was presented in an earlier cycle. Drain mode: the manager
       face's valids and readies 0, no AW or AR but the one waiting at the entry, owed W
       beats presented, each beat the unit makes with WSTRB and WDATA 0, B and R ready. No B or R reaches the manager while a transaction
       accepted before the current drain is open; ``busy_o`` exactly drain mode with a
       transaction open, an AW or AR held or W beats owed, ``open_o`` exactly a transaction
       open, an AW or AR waiting since an earlier cycle or an accepted AW owing W (from
       registers); the unit's open counts, W length
       count and beat count equal the harness's (no underflow)
     - abc pdr, unbounded; covers ``axi_face_drain_cover`` (smtbmc yices, 20 steps)
     - ``rst_ni`` low in the first cycle, free later; ``drain_i`` high while ``rst_ni``
       is, otherwise free, falling only after a cycle with ``busy_o`` low (the cluster's
       held release). Manager in normal mode: AW, W and AR held until ready with a stable
       payload, WLAST on beat ``len + 1`` of its burst once the burst's AW is presented, an
       AW or AR only while fewer than ``MaxOpen`` are open in its direction; free in drain
       mode (in reset). Subordinate: readies free, B and R held until ready with a stable
       payload, a B only for an accepted AW whose last W beat has passed, an R only while an
       accepted AR awaits its last R. Opaque payloads of 2 to 8 bits, the full 8-bit length
   * - ``axi_sub_face_drain``
     - ``nj_axi_sub_face_drain`` at ``IdWidth`` 2, ``MaxRdOpen`` and ``MaxWrOpen`` 3: on the
       SoC side B and R valid held until ready with a stable payload in both modes and across
       the changes of mode; one B per accepted AW after its W burst has left the W register,
       ``len + 1`` R beats per accepted AR with RLAST on the last, in acceptance order, with
       the oldest open transaction's ID, no answer without an accepted transaction; WREADY
       exactly "W register empty or its beat leaving", so one beat at most ahead of its AW;
       at most ``MaxRdOpen`` ARs and ``MaxWrOpen`` AWs open. Drain mode: no valid or ready on
       the bridge side, AW and AR ready 0, owed beats dropped from the register one per
       cycle and a beat owed to no AW kept, BVALID exactly while the oldest AW's W burst is
       complete, RVALID exactly while an AR is open, every answer not kept from normal mode
       SLVERR with R data 0. Normal mode: AW, AR, B and R passed but for the gates, the
       bridge's W valid exactly "registered beat owed", with the registered SoC beat; AW, W
       and AR valid held until ready at the bridge side. The unit's counts, table heads, beat
       counts and W register equal the harness's; ``open_o`` and ``busy_o`` exact, ``open_o``
       once low stays low in drain mode; with RREADY and BREADY high and the owed W beats not
       yet taken presented, ``open_o`` low within max(256 ``MaxRdOpen``, 257 ``MaxWrOpen`` +
       1) = 772 drain cycles
     - k-induction (smtbmc yices, depth 3, 57 assertions), unbounded; covers
       ``axi_sub_face_drain_cover`` (smtbmc yices, 24 steps)
     - ``rst_ni`` low in the first cycle, free later; ``drain_i`` high while ``rst_ni`` is,
       otherwise free, falling only after a cycle with ``open_o`` low. SoC manager, every
       mode: AXI4 (AW, W and AR held until ready with a stable payload, IDs within
       ``IdWidth``; WLAST free, the unit counts beats by ``AWLEN``). Bridge side in normal
       mode: an in-order subordinate (B and R held with a stable payload, a B only with the
       oldest open AW's ID after its W burst left the register, an R only with the oldest
       open AR's ID and RLAST on beat ``len + 1``); free in drain mode. The full 8-bit
       lengths; R data cut to 2 bits by assumption. Lemmas: FIFO pointers, kept answers, the
       work left

Run times: one ``make formal`` (four jobs) on the shared 8-core machine while other builds
kept its load at 40 to 50: 16 min 35 s wall for the target, 4 min 29 s CPU in all. Wall
times below are inflated by that load; CPU times are those of the proof itself. The longest
proof, ``cdc_fifo_d8``, takes about two minutes of CPU, which bounds the target at about two
and a half minutes on an otherwise idle machine with four jobs (not measured: the machine
was never idle).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - proof
     - result
     - wall (s)
     - CPU (s)
   * - ``cdc_fifo_d4``
     - PASS
     - 354
     - 29
   * - ``cdc_fifo_d8``
     - PASS
     - 995
     - 113
   * - ``core_scoreboard``
     - PASS
     - 208
     - 18
   * - ``dma_axi_rd_em``
     - PASS
     - 30
     - 2
   * - ``dma_axi_rd_sn``
     - PASS
     - 12
     - 0
   * - ``dma_axi_wr_em``
     - PASS
     - 18
     - 1
   * - ``dma_axi_wr_sn``
     - PASS
     - 13
     - 0
   * - ``dma_lane``
     - PASS
     - 31
     - 2
   * - ``fifo_d3``
     - PASS
     - 26
     - 1
   * - ``fifo_d3_ft``
     - PASS
     - 31
     - 2
   * - ``fifo_d4``
     - PASS
     - 52
     - 4
   * - ``fifo_d4_ft``
     - PASS
     - 54
     - 4
   * - ``power_qch_em``
     - PASS
     - 19
     - 1
   * - ``power_qch_sn``
     - PASS
     - 18
     - 1
   * - ``rr_arbiter``
     - PASS
     - 10
     - 0
   * - ``stream_credit_em``
     - PASS
     - 47
     - 3
   * - ``stream_credit_sn``
     - PASS
     - 31
     - 2
   * - ``tcdm_arbiter_em``
     - PASS
     - 96
     - 8
   * - ``tcdm_arbiter_sn``
     - PASS
     - 22
     - 1
   * - ``tcdm_xbar_sn``
     - PASS
     - 517
     - 62

``cdc_fifo_d4_port`` was added later and run alone: PASS, 52 s wall, 52 s CPU.
After the TCDM arbiter's order-matrix grant (TCDM chapter) ``tcdm_arbiter_sn``,
``tcdm_arbiter_em`` and ``tcdm_xbar_sn`` were run again, three at a time on a shared
machine: PASS, 4 s, 8 s and 200 s wall.

``tcdm_bank_ecc``, ``axi_to_tcdm_credit``, ``axi_to_tcdm_beats`` and ``axi_to_tcdm_rsp``
were added later: run by ``make formal`` with ``FORMAL_SBY`` set to the four files (two
jobs, the machine's load about 20 with other builds) all PASS, wall 37, 75, 21 and 11 s,
CPU 15, 31, 7 and 5 s. A cover run (smtbmc, 20 steps) reaches each order group's covers (a
tracked request's last beat, a tracked beat's R and B). One whole ``make formal`` with
them (``FORMAL_JOBS`` 3, beside other builds): all 25 proofs PASS, 1 min 50 s wall for the
target, 283 s CPU in all; the longest, ``cdc_fifo_d8``, 99 s wall.

``power_host_gate`` was added later and run alone by ``make formal`` with ``FORMAL_SBY``
set to it (the machine's load about 15 with other builds): PASS, 3 s wall, 1 s CPU (abc
pdr closes at frame 8). A cover run of the same harness (smtbmc yices, 12 steps) reaches
its three covers: a W beat held upstream (step 1), an AW held at the closed gate and the
gate closed while a write burst still passes W beats (step 2 each). The proof found no
fault in the gate. The other proofs were not run again with it.

The interconnect's proofs (``axi_ic_handshake``, ``_route``, ``_writes``, ``_reads``,
``_rsp``, ``_wdata``, ``_worder``, ``_wcount``) and ``axi_ic_err_sub`` were added later and
run by ``make formal`` with ``FORMAL_SBY`` set to the nine files (``FORMAL_JOBS`` 2, beside
other builds and a layout): all nine PASS, wall 15, 33, 18, 21, 51, 19, 14, 56 and 2 s in
that order, 153 s CPU for the target in all; each takes under a minute of CPU. The depth-2
k-induction proofs find no base-case trace for most planted faults (the faults need four
to seven cycles from reset and give ``UNKNOWN``, which ``make formal`` reports as FAILED),
so the planted-fault runs below raise the depth to 12: every fault then fails at least one
proof with a trace. The proofs found no fault in the interconnect or the error
subordinate. Not proved by these: the hart converter.

The CDC proofs with metastability (``cdc_fifo_*_meta``, ``axi_cdc_bridge_*``) and the
CDC FIFO's three-edge bounds were added later. Run by ``make formal`` with
``FORMAL_SBY`` set to the eleven CDC proofs (the five bridge proofs, the three ``_meta``
proofs and the three plain CDC FIFO proofs again, for the new bounds), three jobs, on the
shared machine at a load of about 20: all PASS, 38 min wall for the target. Wall and CPU
(s): ``axi_cdc_bridge_aw`` 1380 and 509, ``_w`` 1290 and 476, ``_r`` 1265 and 463,
``_ar`` 925 and 413, ``_b`` 861 and 382; ``cdc_fifo_d8_meta`` 459 and 193,
``cdc_fifo_d4_port_meta`` 120 and 58, ``cdc_fifo_d4_meta`` 67 and 31; ``cdc_fifo_d8``
288 and 142, ``cdc_fifo_d4_port`` 85 and 44, ``cdc_fifo_d4`` 57 and 26. The bridge
proofs are above the 5-minute target per proof (known issues). A cover run (smtbmc yices) of
``cdc_fifo_d4_meta`` (40 steps) reaches both of its covers (the FIFO full, the tracked
element popped from a full FIFO; step 13), and of ``axi_cdc_bridge_r`` (25 steps) the R
FIFO full and its tracked beat popped from it (step 20) and a B or R beat held on the
subordinate face (step 11); the manager face's cover is masked in that proof
(``Channels``). Simulation: with the bridge's face properties bound (``nj_axi_formal_bind``)
and the CDC FIFO's new bounds in every ``nj_cdc_fifo``, the benches ``axi_path`` (2 of 2),
``axi_path_sensor_node`` (1 of 1), ``common`` (2 of 2), ``power`` (6 of 6),
``power_sensor_node`` (6 of 6) and ``power_ports`` (3 of 3) passed (``NJ_COV=0``). In a
scratch copy whose write-pointer synchronizers have four stages instead of two (each
beat presented two cycles later, no beat wrong), ``axi_path_s1`` stops at
``a_valid_latency`` in the host bridge's AW FIFO.

``tcdm_bank_ctrl_sn``, ``tcdm_bank_ctrl_em``, ``tcdm_bank_data_sn`` and
``tcdm_bank_data_em`` were added later: run by ``make formal`` with ``FORMAL_SBY`` set to
them (two jobs, the machine's load about 20 with other builds) all PASS, wall 3, 8, 20 and
17 s, CPU 1, 2, 6 and 6 s (an earlier run with ``tcdm_bank_ecc`` beside them: PASS, 47 s). A cover run of the data harness (smtbmc yices, 14 steps)
reaches a successful SC whose old word is checked (step 4), a checked response while a
repair holds the bank (step 5), a checked read after a partial-write merge and after an
AMO Add of the followed row (step 6 each), a repair write of that row (step 7) and a checked
read after it (step 9). With the SECDED decoder in the proof instead of its contract, a
bounded run of the same harness (smtbmc yices) had not finished its third step after 12
minutes.

All 47 proofs in one ``make formal`` (the CI run of ``f818640``, four jobs at a lower
priority beside the regression and a layout on the 8-core machine): 47 of 47 PASS, 46 min
19 s wall, 51 CPU-minutes, the five ``axi_cdc_bridge_*`` proofs most of it (they start
first). The TCDM bank checker's shadow was rewritten after that run (one indexed update
per source instead of one block per row, the same properties): the four bank proofs were
run again and pass.

All 67 runs in one ``make formal`` (65 proofs and the two cover runs ``cdc_handshake_cover``
and ``cdc_sync_cover``; the ``.ci/run`` of ``b0e2fea``, four jobs at a lower priority
beside the regression on the 8-core machine): 67 of 67 PASS, 31 min 14 s wall, 48
CPU-minutes; the 20 runs added after ``f818640`` took 76 s together in a run of their own
(``FORMAL_JOBS`` 2).

``fpss_lsu_em``, ``fpss_lsu_sn``, ``fpss_sync`` and ``fpss_hazard`` were added later: run by
``make formal`` with ``FORMAL_SBY`` set to the four files (``FORMAL_JOBS`` 2, the machine's
load about 9 with other builds and a layout) all PASS, wall 13, 11, 2 and 1 s, CPU 12, 10, 1
and under 1 s (abc pdr; sby's process times, 23 s in all). The other proofs were not run
again with them. Cover runs of the same harnesses (smtbmc yices, 12 to 16 steps; ``mode
cover`` on scratch copies of the ``.sby`` files) reach every cover: for the FP LSU at
``Flen`` 64 and 32 a tracked FP32 load with ``box_i`` written, a load with an error response
and an FP64 store with one (step 5 each), the tracked access waiting behind another with
``ready_o`` low and a request held (step 3), and four accesses accepted in consecutive
cycles under grants in every cycle with the first one's load written in the cycle of the
fourth's acceptance (step 5); for the sync path both buffer entries held while the core is
not ready (step 3), a discard response taken (step 2), a tracked FPU result written back
behind a held result, one waiting while the FPU result ahead of it is written back, and one
taken in the cycle after it entered with another integer result in flight (step 3 each); for
the hazard block an overtaken writer's port-A write of the followed register (step 3), a set
beside a port-B clear and beside an effective port-A clear (step 2 each). The harnesses'
concurrent forms were run in Verilator 5.052 (``--assert``) by throwaway random benches
outside the repository (200,000 cycles each with random resets, the issue stage's rules kept
through the harness's counters): no assertion fails; with the planted faults ``lsu_half``,
``sync_mux`` and ``hazard_eff`` (below) they fail at ``a_trk_write``, ``a_trk_rsp`` and
``a_clr_a``. No unit bench or cluster build runs them. Of the environment rules,
``nj_fpss_checker`` asserts in every FP subsystem simulation that an FPU integer result
finds one in flight (``a_int_result_counted``), that the FPU's and S0's results never reach
the sync path in one cycle (``a_sync_one_source``) and that the register-file write ports
never write one register together (``a_wb_ports_distinct``); the others (S0's one
instruction per cycle, the slot and order conditions of rule 5, the WAW conditions of rule
2, the overtaken writer completing on port A in the next cycle) are the issue stage's code
(``nj_fpss_issue``: ``sync_free``, ``no_int_pending``, ``dst_ok``, ``waw_next``,
``pend_skip_o``) and are not asserted. The proofs found no fault in the three blocks.
``cdc_handshake``, ``cdc_handshake_cover``, ``cdc_sync_w1_hold``, ``cdc_sync_w9``,
``cdc_sync_w3_rv5`` and ``cdc_sync_cover`` were added later: run by ``make formal`` with
``FORMAL_SBY`` set to the six files (``FORMAL_JOBS`` 2, beside other builds and a layout)
all PASS, 8 s wall for the target and 13 s CPU in all (a second run: 31 s wall, most of it
waiting for a shared slot, 14 s CPU). Wall and CPU (s), each proof run alone:
``cdc_handshake`` 8.8 and 8.1 (abc pdr; 1.8 and 1.6 with a 2-bit payload),
``cdc_sync_w1_hold`` 1.1 and 0.7, ``cdc_sync_w9`` 1.5 and 1.2, ``cdc_sync_w3_rv5`` 0.9 and
0.6, ``cdc_handshake_cover`` 3.2 and 2.2, ``cdc_sync_cover`` 1.0 and 0.7. ``cdc_handshake_cover`` reaches a payload held without ``dst_ready_i`` (step 12),
a second payload taken (step 30) and each phase one edge below its bound with the phase
still open, which needs a first stage resolving late (request step 10, acknowledge step 17,
request low step 22, acknowledge low step 25); ``cdc_sync_cover`` reaches the output still
at the old level two edges after a change (step 10) and a change on its way (step 7). The
other proofs were not run again with them.

``fpss_wb_em``, ``fpss_wb_sn``, ``fpss_fpu_req`` and ``fpss_csr`` were added later: run by
``make formal`` with ``FORMAL_SBY`` set to the four files (``FORMAL_JOBS`` 2, through the
machine's shared slots beside a layout and other builds) all PASS, wall 1, 1, 2 and 1 s;
run again one at a time, CPU (user plus system) 1.3, 1.0, 2.2 and 0.4 s (5 s in all). The
other proofs were not run again with them. The write-back proofs use k-induction with the
harness's lemmas: abc pdr proved an earlier form of ``fpss_wb_sn`` (a bound of seven
writers, no lemmas) in 243 s of CPU, beyond the time aimed at per proof. Cover runs
(smtbmc yices, ``mode cover`` on scratch copies, 16 steps, 24 for the write-back) reach
every cover: for the write-back at both configurations the trace queue full (eight records
held, one shown, step 16), a tracked port-B record shown behind the port-A record of its
cycle (step 6), a tracked record with seven records ahead (step 14), both ports writing
with a NaN-boxed port-A value, a push to the last stream with the box flag and an integer
result with flags (steps 1 to 3); for the FPU request register a forwarded operand taken,
two forwarded operands captured (one with both modes), S1 waiting in a later cycle while a
producer is on the FPU output, a take and a load in one cycle with a forward flag (step 6
each) and six operations in flight at a result (step 7); for the CSRs a software abort with
CAUSE 5 beside result flags, an abort while a flush is pending, a flush with another abort
pending, the bus error cleared beside a store error, a ``csrrc`` of ``fcsr`` beside result
flags and a debug abort beside a load error (steps 1 to 3). The tightness of the trace
queue's bound: with ``MaxOwed`` 9 a bounded run (smtbmc yices, 24 steps, scratch copy of
``fpss_wb_sn``) overflows the queue at step 17. The harnesses' concurrent forms were run in
Verilator 5.052 (``--assert``) by throwaway random benches outside the repository (200,000
cycles each with random resets, the environment rules kept by the bench; the write-back at
both configurations, with the queue full in bursts): no assertion fails; with the planted
faults ``wb_bslot``, ``req_nocapture`` and ``csr_buserr`` (below) they fail at
``a_lemma_trk``, ``a_s1_hold`` and ``a_bus_err``. No unit bench or cluster build runs them.
Of the environment rules, ``nj_fpu_checker`` asserts the FPU's push strobes
(``a_strm_push``); the FPU's four-cycle latency of pipelined operations is the FPU
chapter's rule and the forward flag's condition is the issue stage's code, not asserted; the
trace queue's bound of eight writers owed is not a rule of the issue stage (known issues):
``nj_fpss_checker``'s ``a_trace_room`` checks the overflow in every FP subsystem
simulation. The proofs found no fault in the three blocks.
``fpss_seq_em`` and ``fpss_seq_sn`` were added later and run by ``sby`` alone, one at a
time, beside other builds and a layout: both PASS, wall 16 and 10 s, CPU 8 and 5 s
(k-induction closes at depth 2; with yices instead of bitwuzla the edge_main induction step
took 3 min 17 s). A cover run of each (smtbmc bitwuzla, 10 steps) reaches, at both
configurations, a discard response and a discard extended by an ``frep`` (step 2), an abort
with more body to come than queued entries and the core's abort request ending a discarded
body after the entries queued at the abort (step 3), that request among the queued entries,
a CSR access discarded as a queued entry while a body part is counted, an entry executed in
the cycle after such a cut and a cut that keeps the captured entries (step 4), a cut that
removes the second loop record, both records with the ring full and the tracked entry
replayed in inner mode with offset 2 and all four fields selected (step 5), and the head
loop's last output with the next loop captured (step 6); the tracked entry replayed in
outer mode after the stagger counter wrapped, from a ring slot past the index wrap, at step
14 at sensor_node, and not within 23 steps at edge_main (run stopped after 8 minutes; the
index wraps after 16 captures there). The other proofs were not run again with them.
The DMA CDC bridge's proofs (``dma_cdc_bridge_em``, ``_sn``, ``dma_cdc_bridge_flags_em``,
``_flags_sn``) were added later: run by ``make formal`` with ``FORMAL_SBY`` set to the four
files (``FORMAL_JOBS`` 2, beside other builds and a layout; the machine's load about 8): all
PASS, 11 s wall for the target, 20 s CPU in all; wall and CPU of each proof (s) 5 and 6, 2 and
2, 6 and 5, 3 and 3. The flags proofs' structural check (Yosys ``select`` assertions on the
flattened bridge) runs before each proof and fails the proof with an error if a cone holds
anything else. A cover run (smtbmc yices, 48 steps) of ``dma_cdc_bridge_sn`` reaches, for
every channel, the FIFO full on the faces and the tracked beat popped from a full FIFO (step
20 or 21; R, 16 entries, at step 36), and of ``dma_cdc_bridge_flags_sn`` every source face's
ready low (steps 20 and 21, R at 36) and every destination valid held while not ready (steps
11 and 12). The proofs found no fault in the bridge. A bounded check of a scratch harness (not
committed; abc bmc3) with the cluster's reset scheme (the power-on pin and the debug module's
``ndmreset`` as the request of one ``nj_rst_sync`` per domain) and the clocks fixed at 500 and
400 MHz with free phases found no SoC-face AW or AR handshake beyond the beats pushed when
``ndmreset`` is held for 15 or more cluster cycles, to 133 solver steps (about 16 cluster
cycles); with a one-cycle ``ndmreset`` pulse, which the SoC reset synchronizer can miss, the
cluster side alone resets and a stale AW is presented and taken on the SoC face (step 51). The
debug module changes ``ndmreset`` only by DMI writes through its handshake crossing; whether
two of them can take effect within two SoC cycles was not checked. Not proved: resets asserted
in one domain before the other (``ndmreset`` asserts each system reset two cycles of its own
clock after the request, debug chapter; the proofs assert both at once, as the AXI chapter and
the integration guide require of the reset pins), and the bridge's properties have no
simulation form (the FIFO's own properties, ``nj_cdc_fifo_formal_props``, are bound to the
bridge's five FIFOs in every simulation).

With the flag flops of ``PortFlags`` (four-edge bounds, the flags proofs' new cone check
and lemmas) every proof that reads ``nj_cdc_fifo`` was run by sby one at a time (``nice``,
beside layouts, the machine's load 20 to 30): all PASS. Wall and CPU (s): ``cdc_fifo_d4`` 46
and 30, ``cdc_fifo_d4_meta`` 41 and 28, ``cdc_fifo_d8`` 193 and 142, ``cdc_fifo_d8_meta`` 151
and 142, ``cdc_fifo_d4_port`` 53 and 51, ``cdc_fifo_d4_port_meta`` 76 and 70;
``dma_cdc_bridge_em`` 6 and 5, ``_sn`` 3 and 2, ``_flags_em`` 8 and 5, ``_flags_sn`` 6 and 4;
``axi_cdc_bridge_b`` 431 and 396, ``_ar`` 456 and 430, ``_r`` 614 and 590, ``_w`` 564 and
546, ``_aw`` 543 and 518 (``PortFlags`` 0, the same properties). A cover run (smtbmc yices,
50 steps) of ``dma_cdc_bridge_flags_sn`` reaches every source face's ready low (steps 20 and
21, R at 36) and every destination valid held while not ready (steps 13 and 14), and of
``dma_cdc_bridge_sn`` every channel's FIFO full and its tracked beat popped from it (steps 20
and 21, R at 36).

``axi_face_drain`` and ``axi_face_drain_cover`` were added later and run by sby one at a
time on the drain unit of ``d3f8421`` (``nice``, beside other builds). The cover run passes
(3 s wall): a drain that absorbs a last R and a B and completes an owed W burst, then
``busy_o`` falls (step 4), an R at the manager after such a drain (step 6), the drain ending
a burst begun in normal mode, a W beat waiting across the entry into drain mode, a held AW
and a held AR taken in drain mode (step 2 each) and the AW gate closed with an AW waiting
(step 3). The proof fails at step 2 (3 s wall): at step 1 an AW (``len`` 0x51) and its first W
beat (WDATA 0x08, WSTRB 1, WLAST 0) are presented and not accepted; at step 2 the system
reset is asserted and the beat stays valid with WDATA and WSTRB 0 (the W payload-stability
assertion). The unit presents the drain's zero beat in place of the waiting one: it keeps
the W payload stable only within one mode (its checker's ``a_w_payload_hold``), while AXI4
holds it until the handshake, as the unit does for AW and AR. On a scratch copy that keeps
the waiting beat's data and strobes (a valid flop and ``DataWidth + DataWidth / 8`` flops
loaded with the manager's W in normal mode, selected in drain mode while that beat waits)
every property holds: PASS, 103 s wall, 100 s CPU. On the unit with the registered mode
input ``drain_i``, ``open_o`` and the W gate from registers, with the harness's added
properties (a W beat only for an AW presented in an earlier cycle, ``open_o``): PASS, 401 s
wall, 309 s CPU (``nice``, beside two top-level builds). The concurrent forms ran in Verilator
5.052 in a throwaway random bench outside the repository (the environment rules kept by the
bench, random drains released once ``busy_o`` is low, rare power-on resets): on that copy
200,000 cycles at each of four seeds with no assertion failing (about 900 drains a run,
1,800 to 2,000 R and as many B absorbed, 630 to 660 W bursts ended by the drain); on the
committed unit ``a_s_w_hold`` fails at cycle 446, on the early-WLAST fault below
``a_w_last``.

``axi_sub_face_drain`` and ``axi_sub_face_drain_cover``, run by sby one at a time: the proof
passes, k-induction at depth 3 with the harness's lemmas, 10 s wall; abc pdr did not
converge on the 8-bit beat counters. The cover run passes (about 2 s) and reaches all nine
covers: drain mode entered with a kept R (step 3), with a kept B (step 4), with owed W beats
of a burst already begun (step 3) and with a partial read burst (step 3); such a drain
answered whole, ``open_o`` falling (step 6); normal mode after it with an R from the bridge
(step 8); a W beat taken before its AW (step 1); drain mode entered with such a beat waiting
in the W register (step 2), and that beat forwarded to the bridge after the release (step
4). The planted faults below were run on scratch copies of the unit (never committed),
four of them on a copy without the W register.

Simulation. With the properties modules bound, these unit benches passed: ``common`` (2 of
2 tests, with ``tb_common`` also running the FIFO harness), ``tcdm`` (2 of 2), ``core``
(26 of 26: the scoreboard's allocation and release rules hold in the core), ``dma`` and
``dma_sensor_node`` (12 of 12 each: the AXI rules of the DMA proofs hold against the
bench's AXI agent), ``stream`` and ``stream_sensor_node`` (10 of 10 and 9 of 9: the FP
subsystem rules of the stream proof, the direction rule included, hold in the bench) and
``tcdm_sensor_node`` (1 of 1);
``dot_fp64`` at edge_main (seed 7) and at sensor_node (seed 3) passed with every
properties module bound in the cluster builds (the power unit's only there). The first
edge_main cluster build was stopped by the kernel's out-of-memory killer (concurrent builds
had exhausted the shared machine's memory) and passed when rebuilt.

With the sequencer's properties and reference bound (``nj_fpss_formal_bind``, the core's
offload rules as assertions, ``NJ_COV=0``), ``fpss`` (14 of 14) and ``fpss_sensor_node``
(12 of 12) passed, as did ``power`` and ``power_sensor_node`` (7 of 7 each; they read the
same assertion list), and the cluster runs ``frep_modes``, ``frep_b2b``, ``frep_ldst``,
``frep_abort_stream`` and ``dbg_halt_frep`` at sensor_node passed. With the module as it
was before its no-bubble property also covered the first pass from the queue,
``frep_sync_stall``, ``dot_fp64`` and ``gemm`` at sensor_node and ``frep_modes``,
``frep_b2b``, ``dot_fp64`` and ``frep_abort_stream`` at edge_main passed. In a scratch copy whose stagger counter wraps one step late,
``fpss_prog1`` stops at ``a_trk_data`` (about cycle 1620) while ``fpss_dot_perf`` and
``fpss_frep_cut`` stop at the bench's own register checks first (the tracked entry is a
pseudo-random pick), so the bound module is live.

With the SECDED properties in the bank checker, the eight TCDM benches passed (``tcdm``,
``tcdm_rel``, ``tcdm_aging``, ``tcdm_sensor_node``, ``tcdm_rel_sensor_node``,
``tcdm_aging_sensor_node``, ``tcdm_ports_sensor_node`` and ``tcdm_rules_sensor_node``: 24 of
24 tests, ``NJ_COV=0``). In a scratch copy whose decoder corrects data bits 0 to 31 only,
``rules_sn_corr`` and ``rules_sn_rand_s11`` stop at the bank checker's
``a_ecc_single_corrected`` (single-bit errors in data bits 32 and 34) before the bench's
own checks. With the AXI-to-TCDM properties and lemmas bound, ``axi_path`` (2 of 2) and
``axi_path_sensor_node`` (1 of 1) passed, and ten sensor_node cluster runs with every
properties module bound (``dot_fp64`` seed 3, ``host_load_64k`` and the eight ``ecc_*``
tests) passed. In a scratch copy whose R FIFO takes ``last`` from the first tag stage,
``axi_path_sensor_node_s1`` fails at ``a_r_order`` in the same cycle as the protocol
checker's ``a_r_last``.
With the interconnect's and the error subordinate's properties bound as well (their
untagged groups: handshakes, routing, ordering and limits, subordinate rules, response
counts and the tracked B and R beats, the W beat rule; every error subordinate property),
``axi_path`` (2 of 2) and ``axi_path_sensor_node`` (1 of 1) passed (``NJ_COV=0``). A first
build whose bind left the W routing inputs unconnected stopped at ``a_w_take`` in cycle
13, so the bound module is live in these benches; no planted fault was run in simulation,
and the cluster builds were not run with the new properties.

With the bank's control properties in the bank checker (``nj_tcdm_bank_formal_props``, every
row followed, ``NJ_COV=0``): ``tcdm_sensor_node`` (1 of 1), ``tcdm_ports_sensor_node`` (1 of
1), ``tcdm_aging`` (2 of 2), ``tcdm_aging_sensor_node`` (1 of 1), ``tcdm_rel_sensor_node``
(2 of 2) and ``tcdm_rules_sensor_node`` (13 of 13) passed. The sensor_node cluster run
``ecc_scrub_repair`` (seed 50) passed with them bound (``PERF scrub_first_sweep_cycles``
131,095). Not run with them: ``tcdm`` and ``tcdm_rel`` at edge_main (their builds had not
finished on the loaded machine) and the other cluster tests. In a scratch copy whose merge
takes the byte enables of bytes 0 to 3 for bytes 4 to 7, ``tcdm_sensor_node_s3`` stops at
``a_rsp_data`` (row 257 of bank 7, cycle 850) in the same cycle as the bench's own check.

With the host gate checker's properties and upstream rule (concurrent forms), the power
benches ``power`` (5 of 5), ``power_sensor_node`` (5 of 5) and ``power_ports`` (2 of 2)
passed, and ten sensor_node cluster runs (``power_quiesce``, ``qch_host_stopped``,
``qch_dma_drain``, ``qch_irq_stopped``, ``qch_deny_busy``, ``qch_ext_store_wfi``,
``qch_fetch_wfi``, ``host_valid_gap``, ``dma_irq_host`` and ``host_load_64k``;
``host_load_16k_burst_cycles`` 2995, idle accept 6 to 7 cycles), all ``NJ_COV=0``. Scratch
copies of the gate against ``power_ports``: with W opened by any upstream AW valid,
``power_ports_accept_deny`` fails at ``a_w_after_aw`` (cycle 300); with the AR block
register held once set, both tests fail at ``a_open_after_stop`` (cycles 45 and 73); with
``closed_o`` from either channel, ``power_ports_accept_deny`` fails at ``a_closed_idle``
(cycle 345). With the AW channel closing whenever ``stop_i`` is high, ``power_ports``
passes (in its two tests no AW waits downstream in a cycle in which the stop rises), while
``qchannel_accept_deny`` and ``power_sn_accept_deny_bp`` stop at the bench's protocol
checker on the gate's downstream port (cycles 1740 and 2279); with that checker removed
from the scratch bench, ``qchannel_accept_deny`` fails at the gate checker's
``a_aw_stable`` in the same cycle.

With the handshake and level synchronizer harnesses in ``tb_common_props`` (two handshake
harnesses with a 41-bit payload, one from ``clk`` to ``clk_b`` and one back, ``clk_b`` at
1.3 times the period; the three ``cdc_sync`` parameterizations sampling on ``clk_b``
inputs that change on ``clk``, the ``MinHold`` input at most every fourth ``clk`` cycle),
the ``common`` bench passed (2 of 2, ``NJ_COV=0``). A scratch bench with the same
harnesses (not committed) stopped at ``a_ready_idle`` with the handshake's request dropped
on the unsynchronized acknowledge, and at ``a_lag`` with the level synchronizer's input
inverted.

Planted faults. Each proof was run once on a scratch copy of its block with one fault
(never committed); every one failed with a counterexample:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - proof
     - fault
     - failed assertion (step)
   * - ``tcdm_arbiter_sn``
     - aging loses its priority over the round-robin pointer (the "crossbar aging" plant
       above, which the TCDM bench did not catch)
     - aged request first (step 2)
   * - ``tcdm_arbiter_sn``
     - the priority mask never moves
     - grants before the tracked aged request (step 3)
   * - ``tcdm_xbar_sn`` (at 4 ports)
     - the arbiter's priority mask never moves
     - wait bound (step 22)
   * - ``tcdm_arbiter_sn`` (order matrix)
     - the old flags left out of the order matrix
     - aged request first (step 2)
   * - ``fifo_d3``
     - the write pointer wraps one entry early
     - tracked element at the head (step 4)
   * - ``cdc_fifo_d4``
     - the full flag compares the wrong gray bit
     - level within ``Depth`` (step 23)
   * - ``cdc_fifo_d4_port``
     - the head register loads the entry at the current read pointer on a pop
     - tracked element at the head (step 14)
   * - ``cdc_fifo_d4_meta``
     - binary pointers cross instead of gray ones (``bin_to_gray`` returns the binary
       pointer, the full flag compares in binary form); the same FIFO passes
       ``cdc_fifo_d4``, whose synchronizers are plain flops (27 s)
     - head element presented within three edges (step 12: a pointer sampled with one
       changing bit late reads as an older pointer)
   * - ``cdc_fifo_d4_meta``
     - the full flag inverts only the top bit of the synchronized read pointer (the binary
       form of the compare)
     - level within ``Depth`` (step 15)
   * - ``cdc_fifo_d4_meta``
     - the pointer code is ``bin ^ (bin >> 2)`` instead of the gray code
     - head element presented within three edges (step 12)
   * - ``axi_cdc_bridge_b``
     - B valid held low on the subordinate face
     - head element presented within three edges (step 13)
   * - ``axi_cdc_bridge_r``
     - the R FIFO pops on ``b_ready`` instead of ``r_ready``
     - R valid held until ready with a stable payload (step 18)
   * - ``axi_cdc_bridge_w``
     - the FIFOs' empty flag ignores bit 0 of the gray pointers
     - head element presented within three edges (step 12)
   * - ``stream_credit_sn``
     - a read is loaded while all credits are in use (``<=`` for ``<``)
     - reads in flight plus entries within the depth (step 4)
   * - ``dma_axi_rd_sn``
     - AR issued with ``MaxReads`` outstanding (``<=`` for ``!=``)
     - count within ``MaxReads`` (step 6)
   * - ``dma_axi_wr_sn``
     - a B decrements the count even when an AW issues in the same cycle
     - count equals the AWs issued (step 4)
   * - ``dma_lane``
     - a read is requested without a credit
     - credits plus reads in flight (step 8)
   * - ``core_scoreboard``
     - a release in the cycle of an allocation decrements the count
     - count equals the busy registers (step 3)
   * - ``power_qch_sn``
     - DENIED goes to CONTINUE without waiting for QREQn high
     - legal transition (step 7)
   * - ``power_qch_em``, ``power_qch_sn``
     - the controller resets into RUN (QACCEPTn 1, the QREQn synchronizer's reset value 1),
       as before the reset into STOPPED
     - QACCEPTn and QDENY low in reset (step 0)
   * - ``power_qch_em``, ``power_qch_sn``
     - QACCEPTn loaded from the state register instead of the next state (one cycle late)
     - EXIT at most 4 cycles (step 5)
   * - ``power_host_gate``
     - the AW channel closes whenever ``stop_i`` is high (``aw_block_d = stop_i``)
     - downstream AW held until ready (step 2)
   * - ``power_host_gate``
     - the same on AR
     - downstream AR held until ready (step 2)
   * - ``power_host_gate``
     - the W count takes only accepted AWs (``aw_first && dn_rsp_i.aw_ready``)
     - downstream W held until ready, W passes while open (step 2)
   * - ``power_host_gate``
     - W opens with any upstream AW valid, held or not
     - W only after its burst's AW (step 2)
   * - ``power_host_gate``
     - upstream W ready without the W rule (``dn_rsp_i.w_ready`` alone)
     - W one for one (step 1: a beat lost)
   * - ``power_host_gate``
     - upstream W ready low on last beats
     - W one for one (step 1: a beat duplicated)
   * - ``power_host_gate``
     - upstream AW ready not gated by the closed channel
     - AW one for one (step 2)
   * - ``power_host_gate``
     - B valid gated by the closed AW channel
     - B and R pass unchanged (step 2)
   * - ``power_host_gate``
     - AR valid not gated by the closed channel
     - AR one for one, no AR below a closed channel, ``closed_o`` idle (step 3)
   * - ``power_host_gate``
     - ``closed_o`` with either channel closed
     - ``closed_o`` only with no AW or AR presented (step 2)
   * - ``power_host_gate``
     - the AW block register toggles while ``stop_i`` is high
     - closed stays closed while ``stop_i`` is high (step 3)
   * - ``power_host_gate``
     - the AR block register holds once set (``stop_i || ar_block_q``)
     - open one cycle after ``stop_i`` is low (step 6)
   * - ``tcdm_bank_ecc``
     - the decoder does not correct data bit 40 (its comparator ANDed with ``i != 40``)
     - single error corrected and flagged (step 0)
   * - ``tcdm_bank_ecc``
     - the encoder's check bit 3 is always 0
     - code word of the chapter's matrix (step 0)
   * - ``tcdm_bank_ecc``
     - the first two columns of the shared table swapped (a valid SECDED code, consistent
       in encoder and decoder)
     - code word of the chapter's matrix, single error corrected (step 0)
   * - ``tcdm_bank_ctrl_sn``
     - scrub accesses answer (``rsp_o.valid`` without ``!scrub_s2_q``)
     - k-induction ``UNKNOWN``; BMC (12 steps): one response per grant (step 4)
   * - ``tcdm_bank_ctrl_sn``, ``tcdm_bank_data_sn``
     - the merge hold drops its ``s2`` cycle (``merge_busy`` without the ``s2`` term)
     - merge holds the bank (step 3); the followed word's value (step 5)
   * - ``tcdm_bank_ctrl_sn``
     - an SC broadcasts no reservation clear (``res_clear_o`` for LR only)
     - reservation clear of the LR or SC in ``s1`` (step 2)
   * - ``tcdm_bank_ctrl_sn``, ``tcdm_bank_data_sn``
     - partial writes and AMOs clear no reservation (the merge term left out of
       ``writes_word_s1``)
     - k-induction ``UNKNOWN``; BMC (12 steps): reservation table against the chapter's
       (step 4)
   * - ``tcdm_bank_ctrl_sn``
     - the scrub claim one cycle late (``wait_q >= wait_i``)
     - scrub wait count within ``max(SCRUB_WAIT, 1)`` (step 3)
   * - ``tcdm_bank_data_sn``
     - the merge byte mask: bytes 4 to 7 take the enables of bytes 0 to 3
     - k-induction ``UNKNOWN``; BMC (12 steps): the followed word holds the reference's
       value (step 5)
   * - ``tcdm_bank_data_sn``
     - AMO Min and Max compare unsigned
     - k-induction ``UNKNOWN``; BMC (12 steps): the followed word's value (step 5)
   * - ``tcdm_bank_data_sn``
     - the repair address: a corrected read queues the row of ``s1`` instead of ``s2``
     - k-induction ``UNKNOWN``; BMC (12 steps): the queued repair within its bound (step 4)
   * - ``axi_to_tcdm_credit``
     - a read beat taken in the cycle of an R handshake still takes a credit
     - R credits plus beats in flight plus entries (step 10)
   * - ``axi_to_tcdm_beats``
     - the burst generator marks last one beat early (``left_q == 8'd2``)
     - read beat ID and last of the tracked AR (step 4)
   * - ``axi_to_tcdm_rsp``
     - the R FIFO takes ``last`` from the first tag stage instead of the second
     - k-induction: the tracked-beat lemma fails in the induction step (result
       ``UNKNOWN``, no base-case trace at depth 3); BMC of the same harness to 16 steps:
       the lemma and the tracked R's ID and last fail at step 7
   * - ``axi_ic_handshake``, ``axi_ic_err_sub``
     - the error subordinate loads the AR's ID on every AR valid, not only on an accepted
       AR
     - error subordinate's R stable (step 7); R with the AR's ID (step 3)
   * - ``axi_ic_route``
     - the host's out-of-window requests decode to the external master
     - AW at subordinate 3 routed by its address (step 3)
   * - ``axi_ic_writes``
     - the ordering gate lets an AW join outstanding writes only at another subordinate
       (``!=`` for ``==``)
     - all writes at the recorded subordinate (step 4)
   * - ``axi_ic_reads``
     - the read counter decrements on every R beat taken, not only on the last
     - counter equals the reads at the subordinates (step 4)
   * - ``axi_ic_rsp``
     - the R burst lock ignored (any subordinate granted mid-burst)
     - contiguity lemma: beats behind an open burst carry its tag (step 4)
   * - ``axi_ic_rsp``
     - B ID bit 0 cleared on the way to the manager
     - tracked B at its place with its ID (step 3)
   * - ``axi_ic_err_sub``
     - the last R beat one beat early (``rd_left_q == 8'd2``)
     - ``len + 1`` beats with last on the final one (step 3)
   * - ``axi_ic_wdata``, ``axi_ic_worder``
     - the W output slice takes manager 0's W beat whatever the routing FIFO's head
     - W entries of the FIFO head's manager (step 4); tracked W burst from its AW's
       manager (step 4)
   * - ``axi_ic_wdata``
     - the routing FIFO pops on every W beat, not on the last
     - bursts owed against FIFO entries (step 4); ``axi_ic_worder`` passes, as it assumes
       ``axi_ic_wdata``'s properties
   * - ``axi_ic_wcount``
     - the W output slice takes manager 0's W beat whatever the routing FIFO's head (as
       above)
     - AWs against FIFO entries, last beats and completed bursts (step 4)
   * - ``fpss_lsu_em``, ``fpss_lsu_sn``
     - ``lsu_be``: the FP32 byte enables swapped (``8'h0f`` for ``addr[2]`` set)
     - tracked request's payload (step 2)
   * - ``fpss_lsu_em``, ``fpss_lsu_sn``
     - ``lsu_half``: the FP32 load takes the other half of the response word
     - tracked load's write data (step 5)
   * - ``fpss_lsu_em``, ``fpss_lsu_sn``
     - ``lsu_errwe``: a load with an error response still writes its ``rd``
     - tracked completion: write enable (step 5)
   * - ``fpss_lsu_em``, ``fpss_lsu_sn``
     - ``lsu_nogntrec``: the grant record takes every presented request, granted or not
     - one completion three cycles after each grant, none otherwise (step 5)
   * - ``fpss_lsu_em``, ``fpss_lsu_sn``
     - ``lsu_pop``: the request queue also pops on ``valid_i`` (a request dropped
       without a grant)
     - ``ready_o`` exactly while fewer than two accesses are held (step 3)
   * - ``fpss_lsu_em``
     - ``lsu_skidload``: the request queue's output register (``nj_skid_buffer``, scratch
       copy) also loads while its request waits for a grant
     - request held with its payload until granted (step 3)
   * - ``fpss_lsu_em``
     - ``lsu_box``: the NaN-box of an FP32 load ``32'h7fff_ffff``
     - tracked load's write data (step 5); ``fpss_lsu_sn`` passes (``Flen`` 32 drops
       the upper half: the fault is not observable there)
   * - ``fpss_sync``
     - ``sync_mux``: the buffer's input takes the FPU result while S0 pushes
     - tracked result's ``rd``, data and ``discard`` at the core (step 2)
   * - ``fpss_sync``
     - ``sync_depth``: the rd queue has one entry
     - no push into a full rd queue (step 2)
   * - ``fpss_sync``
     - ``sync_lost``: S0's local results are not pushed into the buffer
     - results held plus in flight equal the slots in use (step 2)
   * - ``fpss_sync``
     - ``sync_ready``: the buffer's output also drains whenever a result enters
     - results held plus in flight equal the slots in use (step 3)
   * - ``fpss_hazard``
     - ``hazard_eff``: ``clr_a_eff_o`` ignores the overtaken writer (``clr_a_i`` alone)
     - port-A write effective exactly when no other writer remains (step 3)
   * - ``fpss_hazard``
     - ``hazard_order``: a clear in the cycle of a set of the same register wins
     - pending bit exactly while a writer is in flight (step 4)
   * - ``fpss_hazard``
     - ``hazard_clrb``: a port-B clear is dropped in a cycle with any set
     - pending bit exactly while a writer is in flight (step 6)
   * - ``fpss_hazard``
     - ``hazard_skipset``: every set, not only an overtaking one, marks the next port-A
       write as overtaken
     - port-A write effective and reported overtaken as the writers give (step 2)
   * - ``fpss_hazard``
     - ``hazard_skiprd``: ``clr_a_skip_o`` without the register compare (``skip_q`` alone)
     - none: passes. Under the issue stage's rule the port-A write after an overtaking
       set is always the overtaken writer's, so the compare never decides (not a fault
       the cluster can show)
   * - ``cdc_handshake``
     - ``src_ready_o`` without the synchronized acknowledge (``!src_req_q`` alone)
     - ready only after the four phases (step 17)
   * - ``cdc_handshake``
     - ``dst_valid_o`` without the acknowledge (``dst_req_sync`` alone)
     - presented only while open (step 12: the payload presented twice)
   * - ``cdc_handshake``
     - the payload register loads on every ``src_valid_i``
     - payload register holds the open payload (step 9)
   * - ``cdc_handshake``
     - the acknowledge drops one cycle after it rises, whatever the request
     - presented only while open (step 15)
   * - ``cdc_handshake``
     - three stages in the request synchronizer
     - request to ``dst_valid_o`` within 3 edges (step 12)
   * - ``cdc_handshake``
     - three stages in the acknowledge synchronizer
     - acknowledge to request low within 4 edges (step 19)
   * - ``cdc_handshake``
     - ``dst_data_o`` from ``src_data_i`` instead of the payload register
     - presented with the open payload (step 10)
   * - ``cdc_handshake``
     - the request drops on the destination's acknowledge flop, not synchronized
     - ready only after the four phases (step 13)
   * - ``cdc_handshake``
     - the acknowledge resets to 1
     - valid and acknowledge low in reset (step 0)
   * - ``cdc_handshake``
     - the acknowledge rises on ``dst_valid_o`` without ``dst_ready_i``
     - held until ready (step 13)
   * - ``cdc_sync_w1_hold``, ``cdc_sync_w9``, ``cdc_sync_w3_rv5``
     - three stages per synchronizer
     - output equal to an input stable for 3 edges (steps 15, 11, 11)
   * - ``cdc_sync_w1_hold``, ``cdc_sync_w9``, ``cdc_sync_w3_rv5``
     - each bit's reset value inverted
     - reset value in reset (step 0)
   * - ``cdc_sync_w1_hold``, ``cdc_sync_w9``, ``cdc_sync_w3_rv5``
     - each input bit inverted
     - ``w1_hold``: no level lost or added (step 9); the others: output equal to a stable
       input (step 11)
   * - ``cdc_sync_w9``, ``cdc_sync_w3_rv5``
     - every bit synchronizes input bit 0 (the same at Width 1: ``w1_hold`` passes)
     - output equal to a stable input (step 11)
   * - ``cdc_sync_w3_rv5``
     - every bit takes the reset value of bit 0 (the same with reset 0: ``w9`` passes)
     - reset value in reset (step 0)
   * - ``fpss_wb_em``, ``fpss_wb_sn``
     - ``wb_none``: port A also writes results whose tag says ``DestNone``
     - port-A write enable and one destination per result (step 2)
   * - ``fpss_wb_em``, ``fpss_wb_sn``
     - ``wb_bslot``: port B's trace record written into port A's entry
     - k-induction ``UNKNOWN``; BMC (20 steps): the tracked record in its entry (step 4)
   * - ``fpss_wb_em``, ``fpss_wb_sn``
     - ``wb_pop``: the trace queue pops only while it holds two or more records
     - k-induction ``UNKNOWN``; BMC (20 steps): one record per cycle while a tracked one
       waits (step 4)
   * - ``fpss_wb_em``, ``fpss_wb_sn``
     - ``wb_ovf``: ``trace_overflow_o`` compares with ``>=`` (raised with eight records)
     - k-induction ``UNKNOWN``; BMC (20 steps): no overflow (step 15, the queue filled)
   * - ``fpss_wb_em``, ``fpss_wb_sn``
     - ``wb_intrd``: the sync response's ``rd`` from the tag instead of ``int_rd_i``
     - integer result's ``rd`` and data (step 1)
   * - ``fpss_wb_em``
     - ``wb_box``: the NaN-box of an FP32 result ``32'h7fff_ffff``
     - stream data (step 1); ``fpss_wb_sn`` passes (``Flen`` 32 drops the upper half:
       not observable there)
   * - ``fpss_fpu_req``
     - ``req_nocapture``: a forwarded operand not taken is not captured (S1 keeps its
       old operand)
     - S1's request against the loaded one with forwarded operands (step 7)
   * - ``fpss_fpu_req``
     - ``req_fwdkeep``: the forward flags kept while S1 waits
     - S1's forward flags (step 7)
   * - ``fpss_fpu_req``
     - ``req_accpipe``: the forwarding record also takes divide and square-root
       operations
     - forwarding record of pipelined operations three cycles back (step 5)
   * - ``fpss_fpu_req``
     - ``req_inflight``: the in-flight count adds ``load_i`` also while S1 is not free
     - in-flight count equals S1 plus accepted, not returned (step 3)
   * - ``fpss_fpu_req``
     - ``req_unbox``: an improperly boxed forwarded value unboxes to ``CanonNanS ^ 1``
     - S1's request with the captured operand (step 7)
   * - ``fpss_csr``
     - ``csr_clear``: ``csrrc`` computes ``old & wdata``
     - read value and ``fflags`` against the model (step 3)
   * - ``fpss_csr``
     - ``csr_flags``: result flags replace ``fflags`` instead of ORing into it
     - read value and ``fflags`` (step 2)
   * - ``fpss_csr``
     - ``csr_dbglevel``: the debug abort on the level of ``dbg_abort_i``, not its edge
     - ``abort_o`` and ``abort_ext_o`` (step 2)
   * - ``fpss_csr``
     - ``csr_buserr``: the clearing write also drops an error of the same cycle
     - ``bus_err_o`` (step 2)
   * - ``fpss_csr``
     - ``csr_flushnow``: the flush fires without waiting for ``fpu_empty_i``
     - ``flush_o`` (step 3)
   * - ``fpss_csr``
     - ``csr_cause``: a load error records CAUSE 2
     - read value and ``CAUSE`` (step 2)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - the stagger counter wraps one step late (``stg_q > scnt``)
     - tracked entry's output (step 4 in both)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - ``frep.i`` keeps the stagger counter when it moves to the next body entry
     - tracked entry's output (step 5)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - discard mode hands every entry but ``frep`` to S0, integer result or not
     - a discarded entry without integer result popped without waiting for S0 (step 2)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - the abort's queue part leaves out the entry pushed in the abort cycle
     - ``idle_o`` exactly without loop or discard (step 2)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - ``idle_o`` ignores discard mode
     - ``idle_o`` (step 2)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - a cut keeps the head loop when all its captured entries have issued
     - ``idle_o`` (step 5)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - an ``frep`` met in discard mode extends the body part only when its length exceeds
       the body part by two
     - ``idle_o`` (step 3)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - the core's abort request at the head in discard mode leaves the body part as it is
     - ``idle_o`` (step 4); with the reference ruled the same, ``p_disc_body`` (step 4)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - pass-through ignores ``s0_ready_i``
     - ``s0_valid_o`` only with ``s0_ready_i`` (step 2)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - a cut of the second loop record in outer mode keeps its iteration count
     - ``idle_o`` (step 9)
   * - ``fpss_seq_sn``; ``fpss_seq_em``
     - an ``frep`` is allocated with one ring entry fewer free than its body needs
     - tracked entry's output, overwritten in the ring (sensor_node, step 9); at edge_main
       the overwrite needs more than the 14 steps run, with the lemmas the ring-occupancy
       lemma fails (step 5)
   * - ``fpss_seq_sn``, ``fpss_seq_em``
     - row ``m13`` of the mutation table (the second record's rest of body counted with
       ``+ captured``)
     - ``idle_o`` (step 8)

   * - ``dma_cdc_bridge_em``, ``dma_cdc_bridge_sn`` (every run of these plants with depth
       24, so that the base case finds a trace)
     - the bridge's W strobes taken from the data field (``w_out.data`` for ``w_out.strb``)
     - tracked W payload at the head (step 7)
   * - ``dma_cdc_bridge_em``, ``dma_cdc_bridge_sn``
     - the R response's two bits swapped where the bridge packs R
     - lemma: tracked R beat's payload in the model (step 6)
   * - ``dma_cdc_bridge_em``, ``dma_cdc_bridge_sn``, ``dma_cdc_bridge_flags_em``,
       ``_flags_sn``
     - the B FIFO's destination clock is ``soc_clk_i``
     - lemma: faces' auxiliary state equals the model's (step 6); flags proofs: the
       structural check (``b_valid_o``'s flag flop not clocked by ``clk_i``), and with the
       check removed (depth 24) ``b_valid_o`` changes in a step with ``clk_i`` low (step 12)
   * - ``dma_cdc_bridge_em``, ``dma_cdc_bridge_sn``
     - the AR FIFO pushes on ``aw_valid_i``
     - lemma: faces' auxiliary state equals the model's (step 7)
   * - ``dma_cdc_bridge_em``, ``dma_cdc_bridge_sn``
     - the W FIFO's destination reset is the cluster reset
     - lemma: faces' auxiliary state (step 6), and level within ``Depth`` (step 6). The
       flags proofs give ``UNKNOWN`` (induction step only, no base-case trace
       in 24 steps)
   * - ``dma_cdc_bridge_flags_em``, ``_flags_sn``
     - the CDC FIFO's ``dst_valid_o`` ANDed with ``dst_ready_i`` (scratch copy of
       ``nj_cdc_fifo``)
     - structural check (an input port in the cone of ``b_valid_o``, the first destination
       valid checked); with the check removed (depth 24): face valid equals the FIFO's
       valid flop (step 11)
   * - ``dma_cdc_bridge_flags_em``, ``_flags_sn``
     - the ready flop (``PortFlags``) resets to 0
     - lemma: ready flop holds its compare of the last source edge (step 0).
       ``cdc_fifo_d4_port`` passes with it: a ready one cycle late out of reset breaks no
       property of the FIFO
   * - ``cdc_fifo_d4_port``; ``dma_cdc_bridge_flags_em``, ``_flags_sn``
     - the ready flop compares the current write pointer instead of the one after this
       cycle's push
     - level within ``Depth`` (step 15: a push into the last free entry leaves ready high
       for one more push); flags proofs (depth 24; at depth 4 ``UNKNOWN``): lemma: ready
       flop holds its compare of the last source edge (step 20)
   * - ``cdc_fifo_d4_port``; ``dma_cdc_bridge_flags_em``, ``_flags_sn``
     - the valid flop is loaded from the current read pointer instead of the one after
       this cycle's pop
     - ``dst_valid_o`` only while the level is above zero (step 14: valid stays high for a
       cycle after the last entry's pop); flags proofs (depth 24; at depth 4 ``UNKNOWN``):
       lemma: valid flop holds its compare of the last destination edge (step 13)
   * - ``dma_cdc_bridge_flags_em``, ``_flags_sn``; ``cdc_fifo_d4_port``
     - the valid flop resets to 1
     - destination valid low in its face's reset (step 0); ``cdc_fifo_d4_port``: level
       within ``Depth`` (step 11: a pop from the empty FIFO as the resets release)
   * - ``dma_cdc_bridge_flags_em``, ``_flags_sn``
     - the CDC FIFO pops on ``dst_ready_i`` without ``dst_valid_o`` (a beat lost)
     - the FIFO's pop is the destination face's handshake (step 0)
   * - ``dma_cdc_bridge_flags_em``, ``_flags_sn``
     - the CDC FIFO's storage read takes the entry after the head (AW, W, AR)
     - destination payload stable while valid and not ready (depth 24, step 14)
   * - ``axi_face_drain``
     - on the scratch copy that keeps the waiting W beat (above): WLAST one beat early in
       drain mode (``w_beat_q + 1 == cur_len``, or length 0)
     - W held with a stable payload (the beat waiting at the entry turns last) and WLAST
       on beat ``len + 1`` (step 2)
   * - ``axi_face_drain``
     - the same copy: ``busy_o`` leaves out the open B count
     - ``busy_o`` exactly drain mode with something open; nothing open once ``busy_o`` is
       low (step 3)
   * - ``axi_sub_face_drain``
     - the bridge's W valid without the owed condition (the registered beat goes on with no
       AW owing beats)
     - bridge W valid exactly "registered beat owed" (base case, step 2); in simulation the
       bound checker's ``a_bridge_w_owed``
   * - ``axi_sub_face_drain``
     - WREADY = ``!w_reg_valid_q`` only (no beat taken in the cycle the registered one
       leaves)
     - WREADY exactly "W register empty or its beat leaving" (base case, step 2); in
       simulation the bound checker's ``a_w_ready``
   * - ``axi_sub_face_drain``
     - the W table popped on the SoC-side W handshake instead of the register's leaving
     - depth-3 induction ``UNKNOWN``; a 12-step bounded run: a B before its W burst left the
       register (step 3); in simulation the bound checker's ``a_unit_counts``
   * - ``axi_sub_face_drain`` (copy without the W register)
     - drain-mode B due with any AW open (``b_due = (b_cnt != 0)``)
     - step 2
   * - ``axi_sub_face_drain`` (copy without the W register)
     - the bridge's RREADY not gated in drain mode
     - step 1
   * - ``axi_sub_face_drain`` (copy without the W register)
     - the kept R beat lost in drain mode
     - 14-step bounded run, step 3
   * - ``axi_sub_face_drain`` (copy without the W register)
     - the AW gate on the count of AWs owing W (``w_cnt``) instead of the open AWs
     - 14-step bounded run, step 4

The sequencer's plants were run bounded (smtbmc bitwuzla, 14 steps) with the harness's
``Lemmas`` at 0, so the failing assertion is a property, not a lemma; the ``m13`` row's
edge_main run kept the lemmas (8 steps).

Findings. The stream proofs found one RTL fault in the stream unit with indirect streams
(read credits ``StreamFifoDepth + 1`` claimed by the request register, grant record, input
register and FIFO; index credits within their count): at sensor_node (FIFO depth 2 for reads
and writes, so the FIFO can fill), with an indirect job, when the FIFO was full and the
response input register kept a read element, an index word arriving on the unit's own port
was loaded into the same register and the read element was lost (its credit never
returned; step 10 from reset, bounded run with smtbmc yices at depth 16 and abc pdr). The
indirect-stream bench's conflict and random tests at sensor_node fired the same checker
(``a_inreg_keep_full``). Index words now have their own input register; both stream proofs
pass unbounded and the bench's tests pass. At edge_main the FIFO has eight entries for five
read credits and cannot fill in read mode. Further observations:

* Stream units: ``wr_ready_o`` is a register computed from the previous cycle's credits, so a
  write reservation accepted in the cycle in which the unit loads a read request puts both
  directions into the FIFO (the proof found it at step 3; the read job then waits for
  credits until a flush). The stream chapter's statement that the two directions never
  overlap holds only for programs that do not write a stream register while its read job
  has elements left; the proof assumes that, and the simulations assert it.
* TCDM arbitration: the chapter's bound is not tight. With 4 ports the largest wait is 16
  cycles against the bound of 19 (the proof fails for a bound of 15 and passes for 16).
  Round robin alone already serves a request that stays asserted within ``NumReq - 1``
  grants; aging changes whom the bank serves first, which only the "aged request first"
  property detects (the aging plant above passes every other property).
* Handshake synchronizer, one side reset alone (a scratch harness, not committed: a
  second reset pin per domain, the shadow counts on the common pin; bounded runs, smtbmc
  yices). A destination reset after the destination took a payload but before the source
  saw the acknowledge clears the acknowledge while the request is still high: after the
  release the destination presents the same payload again (``src_ready_o`` high with the
  request synchronizer not idle, step 19). A source reset with a payload open clears the
  request: the payload is lost and ``src_ready_o`` is high again (step 11). While the
  source's reset is asserted ``src_ready_o`` is high (request and acknowledge synchronizer
  reset), so a payload offered then completes the source handshake and is dropped. The
  cluster relies on none of these: the DMI crossings are reset only by the power-on resets
  (not by ``ndmreset``; debug chapter), which the integration chapter asserts together
  with both clocks running, and once both domain resets are asserted at the same time
  every flop of the cell holds its reset value, the proof's starting state.
* Level synchronizers of more than one bit: ``irq_ext_i`` in ``nj_cluster_sys_ctrl`` and
  ``{cluster_busy_i, irq_ext_i}`` in ``nj_power_qactive`` (Width 8 and 9 at edge_main, 2 and
  3 at sensor_node) carry independent one-bit levels, each used on its own (``mip.MEIP`` per
  hart, the OR into QACTIVE): no bus crosses, so no Gray code or coherence is needed. The
  one bus is ``mtime``'s Gray code in ``nj_power_mtime`` (one bit changes per count, counts
  at least four SoC cycles apart, the crossing's paths bounded by the cluster period). ``nj_cdc_sync``'s
  header says its bits are not coherent; the instances' comments name the signals as
  levels but do not say that each bit is used alone.
* FP sequencer, discard counts against a body the core cuts short. An abort while a body
  is being captured, or an ``frep`` met in discard mode, counts the rest of that body, and
  the core sends its abort request (``csrrw x0, nj_fpstat``) in place of the rest when it
  traps inside the body, also when the abort finds the request at the queue head (a capture
  is not cut in an abort cycle). The chapter's counts keep the entries queued at the abort
  apart from the body's words, so the request ends the counted body and what the core
  offloads after it executes: ``p_disc_body`` holds at both configurations, and the covers
  reach the request after, among and behind the queued entries (step 3 and 4). A single
  count of the larger part, with the request discarded as a body word, fails
  ``p_disc_body`` at step 4 (the reference ruled so, bounded with ``Lemmas`` 0): the
  request and as many later offloads as the count still holds are discarded, and with
  fewer the sequencer stays in discard mode.
* FP sequencer: in the cycle the capture of the second loop record is cut (the core's
  abort request at the queue head while the first loop replays), the first loop issues
  nothing (its replay waits for the cut): one bubble per cut, the only cycle the no-bubble
  property excludes. ``s0_valid_o`` is a load strobe, high only with ``s0_ready_i``
  (proved), so an output never waits to be taken. The ring stores ``op_a`` for every body
  entry (512 flops at edge_main) although body instructions have no integer operand (the
  core offloads ``op_a`` 0 for them); the proofs leave ``op_a`` free and show it carried.

What was run
------------

The section "Status" of the test plan records which tests were run, on what, and with what
result; it is updated with every run of the regression that changes it.
