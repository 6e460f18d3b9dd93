Debug module and core debug mode
================================

The cluster implements a subset of "RISC-V External Debug Support" (version 1.0): a Debug
Module (DM, ``nj_debug``) on the Debug Module Interface (DMI), and Debug Mode in every
integer core (the Sdext chapter of that document). Supported: halt, resume, single step
(``dcsr.step``), ``ebreak`` into Debug Mode (``dcsr.ebreakm``), the halt summary, and the
Access Register abstract command for GPRs, FPRs and CSRs, executed by the halted hart's
register ports. Not supported: Program Buffer, System Bus Access, the Access Memory and
Quick Access commands, triggers, hart array mask, halt and resume groups, halt on reset,
hart reset, authentication. The cluster's memory is reachable for a debugger through the
host AXI slave, which stays usable while harts are halted.

This chapter fixes every field the debug specification leaves to the implementation. The
section names below follow the specification ("Debug Module", "Sdext", "Abstract
Commands"); register and field names are the specification's.

Files (``rtl/debug/debug.f``):

==============================  ===========================================================
file                            content
==============================  ===========================================================
``nj_debug_pkg.sv``             DMI request and response types, register addresses, fields
``nj_debug.sv``                 top: DMI register decode, read mux, instances
``nj_debug_dmi.sv``             DMI request and response crossings (``nj_cdc_handshake``),
                                pending indications
``nj_debug_ctrl.sv``            ``dmcontrol``, ``dmstatus``, ``haltsum0``, per-hart halt,
                                resume, resume-ack and have-reset state, ``ndmreset``
``nj_debug_abstract.sv``        ``abstractcs``, ``command``, ``data0``, ``data1``, command
                                checks and the hart command handshake
==============================  ===========================================================

Core side: ``rtl/core/nj_core_debug.sv`` (Debug Mode state, ``dcsr``, ``dpc``,
``dscratch0``, the abstract command executor), with hooks in the decode and execute stages
and the FP subsystem's debug port.

Debug Module Interface
----------------------

The DMI is the flat ``dmi_*`` port group of ``nj_cluster``, in the SoC clock domain
(``soc_clk_i``, ``soc_rst_ni``):

=====================  ====  ==============================================================
port                   dir   meaning
=====================  ====  ==============================================================
``dmi_req_valid_i``    in    request valid
``dmi_req_ready_o``    out   request accepted on ``valid && ready``
``dmi_req_addr_i``     in    register address, 7 bits
``dmi_req_op_i``       in    0 no operation, 1 read, 2 write, 3 reserved (no operation)
``dmi_req_data_i``     in    write data
``dmi_rsp_valid_o``    out   response valid, one per request, in order
``dmi_rsp_ready_i``    in    response taken on ``valid && ready``
``dmi_rsp_data_o``     out   read data (0 for writes and no operation)
``dmi_rsp_resp_o``     out   always 0 (success); the DM never answers failed or busy
=====================  ====  ==============================================================

Both directions cross through ``nj_cdc_handshake`` (four-phase, two-flop synchronizers).
``dmi_req_ready_o`` is high while the request crossing is idle; an accepted request is
held in the crossing until the DM has answered it, and the DM answers a request only when
the response crossing is idle (the previous response taken and its handshake complete),
so responses return in request order and at most one request and one response are in
flight. The DM answers in the cluster cycle in which it sees the request. Measured (SoC
clock 400 MHz, cluster 500 MHz): 7 SoC cycles from the request being offered to its
response being valid.

Pending indications for the power controller:

* ``dmi_pending_o`` (cluster domain, register): a DMI request has arrived at the DM side
  and has not been answered, or an abstract command is busy.
* ``soc_dmi_pending_o`` (SoC domain, register): a DMI request is offered on the port or is
  held in the request crossing. This one is valid while the cluster clock is stopped, for
  QACTIVE.

Reset and ``ndmreset``
----------------------

The DM and both sides of its DMI crossing are reset only by the power-on resets
(``rst_ni`` through its reset synchronizer, ``soc_rst_ni`` through its own) and by
``dmcontrol.dmactive`` = 0 (below).

``dmcontrol.ndmreset`` = 1 holds the rest of the cluster in reset: every core complex
(integer core with ``dcsr``, ``dpc``, ``dscratch0``; FP subsystem; stream units; L0), the
L1 instruction cache, the narrow AXI interconnect, the AXI-to-TCDM adapter, the control
block (including ``BOOT_ADDR`` and the counters), the DMA window, the power controller's
host gate, transaction counts and ``mtime`` (power chapter), and both sides of the AXI CDC
bridges. The power controller's Q-channel state is on the power-on reset, like the DM. The DM's
``ndmreset`` register starts the reset sequence of ``nj_cluster_resets`` (AXI chapter,
``nj_axi_face_drain``, "Reset sequence after ndmreset"), which asserts the system reset of
each domain through one reset synchronizer per domain (``nj_rst_sync``, whose asynchronous
input is the power-on reset), so every reset net is driven by a synchronizer flop and the
system reset is low whenever the power-on reset is, whatever the DM's register holds before
its own reset. No minimum width of ``ndmreset`` = 1 is assumed. In test mode the system
resets follow the reset pins alone (an ``ndmreset`` then leaves the SoC faces in drain mode
until a power-on reset: known issues).
Transactions that the cluster's own managers (instruction refill, the cores' external
accesses, the DMA engine) have outstanding when ``ndmreset`` is written 1 are dropped with
the managers. The SoC is not reset by ``ndmreset`` and answers what it accepted: the narrow
master's and the DMA's SoC faces drain first, and the system resets are held until the SoC
has answered everything accepted there (AXI chapter), so no such answer reaches a manager,
a count or the L1 of the cluster. Every host transaction accepted at ``s_axi`` is answered
whole across the reset, SLVERR where the reset cut it; new host requests wait at ``s_axi``
until the SoC system reset is released, and the release waits until the host has sent the
W beats it owes and taken every answer (AXI chapter, ``nj_axi_sub_face_drain``).

The TCDM contents are not changed by ``ndmreset``: ``nj_tcdm``'s logic (crossbar, bank
control, scrubber) takes the system reset, but its memory initialization runs only after
``init_rst_ni``, which is the power-on reset alone; the banks' SRAM contents have no reset.

After ``ndmreset`` is released every hart is parked as after power-on (it waits for the
control block's wake). A hart whose halt request bit is set when it leaves reset halts
before executing any instruction (below: halt of a parked hart); this is how a program is
debugged from its first instruction.

``dmstatus.ndmresetpending`` is 1 while ``ndmreset`` is 1, while the reset tree requests or
holds the system reset (``nj_debug``'s ``sys_rst_held_i``: from the cycle after ``ndmreset``
rises until the SoC faces have drained and the sequence's acknowledge has fallen), and for
the three cycles after both are 0 (the synchronizer's release delay).

Debug Module registers
----------------------

DMI addresses not listed read 0 and ignore writes (this includes ``abstractauto``,
``progbuf*``, ``authdata``, ``haltsum1`` to ``haltsum3``, ``hawindowsel``, ``hawindow``,
``sbcs`` and the other system bus registers, ``confstrptr*``, ``nextdm`` and
``dmcs2``). While ``dmactive`` is 0, writes other than to ``dmcontrol.dmactive`` are
ignored and the per-hart halt request, resume request and resume ack bits, ``hartsel``,
``ndmreset``, ``cmderr``, ``busy``, ``data0`` and ``data1`` are held cleared (reads return
these cleared values; ``dmstatus`` still reports the harts' state). The have-reset bits are
kept (they describe the harts, not the DM).

``hartsel`` has ``HARTSELLEN`` = 4: ``hartsello[3:0]`` (``dmcontrol[19:16]``) is
writable, the other ``hartsello`` and ``hartselhi`` bits read 0. The hart index is the
cluster's hart index ``h`` (0 to ``Cfg.NumHarts - 1``, the core complex index);
``mhartid`` of that hart is ``hart_id_base_i + h``. Indices ``Cfg.NumHarts`` to 15 are
nonexistent. ``hasel`` is 0: exactly one hart is selected.

``dmcontrol`` (0x10):

=====================  =========  ===========================================================
field (bits)           access     behaviour
=====================  =========  ===========================================================
haltreq (31)           WARZ       sets (1) or clears (0) the selected hart's halt request bit;
                                  reads 0. No effect on a nonexistent hart.
resumereq (30)         W1         if ``haltreq`` is written 0 and the selected hart is
                                  halted: clears its resume ack bit and sends a resume
                                  request. If the hart is not halted, only its resume ack bit
                                  is cleared.
hartreset (29)         WARL 0     not implemented
ackhavereset (28)      W1         clears the selected hart's have-reset bit
ackunavail (27)        W1         no effect (no hart is ever unavailable)
hasel (26)             WARL 0
hartsello (25:16)      WARL       bits 19:16 writable
hartselhi (15:6)       WARL 0
setkeepalive (5),      W1         no effect
clrkeepalive (4)
setresethaltreq (3),   W1         no effect (``hasresethaltreq`` = 0)
clrresethaltreq (2)
ndmreset (1)           R/W        cluster reset, above
dmactive (0)           R/W        0 resets the DM state (above); reads back the written value
                                  in the next cycle
=====================  =========  ===========================================================

While ``abstractcs.busy`` is 1 a write of ``dmcontrol`` changes only ``ndmreset`` and
``dmactive``: ``hartsel`` is kept, and ``haltreq``, ``resumereq`` and ``ackhavereset`` are
ignored.

``dmstatus`` (0x11, read only), for the selected hart ``h``:

=======================  ==================================================================
field (bits)             value
=======================  ==================================================================
ndmresetpending (24)     above
stickyunavail (23)       0
impebreak (22)           0
allhavereset (19),       have-reset bit of ``h`` (0 if ``h`` is nonexistent); set at
anyhavereset (18)        power-on and whenever ``ndmreset`` is 1, cleared by
                         ``ackhavereset``
allresumeack (17),       resume ack bit of ``h``: set when ``h`` has left the halted state
anyresumeack (16)        after a resume request; cleared by a ``resumereq`` write; 0 after
                         DM reset
allnonexistent (15),     ``h`` >= ``Cfg.NumHarts``
anynonexistent (14)
allunavail (13),         0 (a hart in reset reports running)
anyunavail (12)
allrunning (11),         ``h`` exists and is not halted
anyrunning (10)
allhalted (9),           ``h`` exists and is halted
anyhalted (8)
authenticated (7)        1
authbusy (6)             0
hasresethaltreq (5)      0
confstrptrvalid (4)      0
version (3:0)            3 (version 1.0 of the specification)
=======================  ==================================================================

``hartinfo`` (0x12): ``nscratch`` = 1 (``dscratch0``), ``dataaccess`` = 0, ``datasize`` =
0, ``dataaddr`` = 0: the data registers are not shadowed in the hart (there is no Program
Buffer that could use them). The same value for every hart.

``abstractcs`` (0x16): ``progbufsize`` = 0, ``busy`` (12), ``relaxedpriv`` (11) = 0,
``cmderr`` (10:8, W1C), ``datacount`` = 2. A write while ``busy`` sets ``cmderr`` to 1 if
it is 0 and has no other effect.

``command`` (0x17, write only, reads 0): below.

``data0`` (0x04), ``data1`` (0x05): R/W, reset 0. An access while ``busy`` sets ``cmderr``
to 1 if it is 0; a write while ``busy`` does not change the register, a read returns its
current value.

``haltsum0`` (0x40): bit ``i`` is 1 when hart ``i`` exists and is halted (``hartsel[19:5]``
is always 0, so the register always shows harts 0 to 31).

Abstract commands
-----------------

A write of ``command`` while ``busy`` sets ``cmderr`` to 1 (if 0) and is ignored; while
``cmderr`` is not 0 it is ignored. Otherwise the command is checked in the cycle of the
write, in this order; the first failing check sets that ``cmderr`` and the command has no
effect (``busy`` does not rise); a command that passes checks 1 to 6 raises ``busy`` in
the next cycle and is sent to the hart:

==  ==============================================================  ==========================
#   check                                                           ``cmderr`` on failure
==  ==============================================================  ==========================
1   ``cmdtype`` = 0 (Access Register)                               2 (not supported)
2   bit 23 = 0, ``aarpostincrement`` = 0, ``postexec`` = 0          2
3   ``transfer`` = 0: the command completes here without effect     (success)
4   the selected hart exists and is halted                          4 (halt/resume)
5   ``regno`` names a register of the hart (table below)            3 (exception)
6   ``aarsize`` is allowed for that register (table below)          2
7   the hart executes the access; a nonexistent CSR or a write to   3
    a read-only CSR is refused by the hart
==  ==============================================================  ==========================

Register numbers and sizes:

=====================  ====================================  ==============================
``regno``              register                              ``aarsize``
=====================  ====================================  ==============================
0x0000 .. 0x0FFF       CSR ``regno`` (table below)           2
0x1000 .. 0x101F       GPR ``x0`` .. ``x31``                 2
0x1020 .. 0x103F       FPR ``f0`` .. ``f31``                 2; also 3 when ``Cfg.Flen``
                                                             = 64
any other              does not exist                        (check 5)
=====================  ====================================  ==============================

Data: a 32-bit access uses ``data0``; a 64-bit access uses ``data0`` (bits 31:0) and
``data1`` (bits 63:32). A read writes only the data registers it uses.

* GPRs: ``x0`` reads 0, a write of ``x0`` is ignored (success).
* FPRs at ``Cfg.Flen`` = 64: ``aarsize`` 3 reads and writes all 64 bits; ``aarsize`` 2
  reads bits 31:0 and writes ``{32'hffff_ffff, data0}`` (an FP32 value NaN-boxed, as
  ``flw`` writes it). At ``Cfg.Flen`` = 32: ``aarsize`` 2 only.
* FPR and FP CSR accesses work whatever ``mstatus.FS`` is. A successful write of an FPR or
  FP CSR sets ``mstatus.FS`` to Dirty unless ``FS`` is Off (then it stays Off).
* CSRs: every CSR the core implements, with the side effects of the same access by an
  M-mode ``csrrw`` (write) or ``csrrs`` with ``x0`` (read): the core CSRs of the core
  chapter, ``time`` and ``timeh``, ``mcountinhibit``, the FP CSRs ``fflags``, ``frm``,
  ``fcsr``, ``nj_ssr`` and ``nj_fpstat`` (executed by the FP subsystem's CSR block, so a
  write of ``nj_fpstat`` with ``ABORT`` aborts and a write clearing ``nj_ssr`` flushes the
  streams; a write of ``frm`` or ``fcsr`` also updates the core's copy of ``frm``), and the
  core debug registers ``dcsr`` (0x7B0), ``dpc`` (0x7B1) and ``dscratch0`` (0x7B2).
  ``dscratch1`` (0x7B3) and every unimplemented address give ``cmderr`` 3, and so does a
  write to an address with bits 11:10 = ``11`` (read-only). Writes of ``misa``, ``mip``,
  ``mstatush``, ``mvendorid``-style read-only values behave as in the core chapter.

Command timing (cluster cycles): ``busy`` is high for 5 cycles for a GPR, core CSR or
debug CSR access (DM: wait for the hart's acknowledge to be low, raise ``cmd_valid``; hart:
execute and acknowledge in the next cycle; DM: take the result and drop ``cmd_valid``;
hart: drop the acknowledge; DM: clear ``busy``) and 7 for an FPR or FP CSR access (the
core's request register and the FP subsystem's answer register add two). An access is
complete long before the next DMI access arrives (about 7 SoC cycles later), so a
debugger does not see ``busy`` in practice.

Hart command interface
----------------------

Per hart, in ``nj_pkg``: ``nj_dbg_req_t`` (DM to hart, all registers of the DM) and
``nj_dbg_rsp_t`` (hart to DM, all registers of the core). Every signal into the core is a
level, so none is lost while the core's clock is gated; ``haltreq`` opens the core's clock
gate and a halted core keeps its clock running.

========================  ===================================================================
field                     meaning
========================  ===================================================================
``haltreq``               the hart's halt request bit
``resumereq``             resume request: set by a ``resumereq`` write for a halted hart,
                          cleared by the DM when it sees ``halted`` low (the resume ack bit
                          is set then). The core resumes once per rising level.
``cmd_valid``             an abstract register access for this hart, held until ``cmd_ack``
``cmd_kind``              GPR, FPR or CSR
``cmd_write``             write (else read)
``cmd_wide``              64-bit FPR access (``aarsize`` 3)
``cmd_regno``             register number inside its kind (CSR address, or 0 .. 31)
``cmd_wdata``             ``{data1, data0}``
``halted`` (rsp)          the hart is in Debug Mode
``cmd_ack`` (rsp)         the access is done; held until ``cmd_valid`` falls
``cmd_err`` (rsp)         the hart refused the access (valid with ``cmd_ack``)
``cmd_rdata`` (rsp)       read data, 64 bits (valid with ``cmd_ack``)
========================  ===================================================================

Four-phase: the DM raises ``cmd_valid``, the hart executes once and raises ``cmd_ack``, the
DM takes the result and drops ``cmd_valid``, the hart drops ``cmd_ack``, then the DM clears
``busy``. If the selected hart stops being halted while the DM waits (``ndmreset``), the
command ends with ``cmderr`` 4.

Debug Mode in the core
----------------------

Debug Mode is a stopped state: the core fetches and executes nothing (there is no Program
Buffer, so no instruction ever executes in Debug Mode, and ``dret`` cannot be executed
there). The resume request performs what ``dret`` specifies. ``dret`` (``0x7b200073``)
executed outside Debug Mode is an illegal instruction, as the specification requires, and
so is any CSR instruction on ``dcsr``, ``dpc`` or ``dscratch0`` (these registers are
accessible only through abstract commands).

Entry
~~~~~

The core enters Debug Mode at an instruction boundary, from one of:

* halt request (``cause`` 3): the DM's halt request bit, registered once in the core. The
  next instruction that moves from decode into execute does not execute; it becomes the
  halt point and ``dpc`` is its PC. Not inside an ``frep`` window (from ``frep`` to its
  last body instruction) and never on an instruction with a pending fetch error (the fetch
  exception is not taken; it is raised when the hart resumes and executes that
  instruction). A hart in WFI leaves the WFI state (the ``wfi`` completes) and halts on the
  next instruction.
* halt request on a parked hart (after reset, before the control block's wake): the hart
  enters Debug Mode directly with ``dpc`` = ``hart_ctrl.boot_addr``, cause 3, and leaves
  the park state: after the resume it runs from ``dpc`` although the control block has
  not woken it.
* ``ebreak`` with ``dcsr.ebreakm`` = 1 (``cause`` 1): the ``ebreak`` does not trap and does
  not retire; ``dpc`` is its PC. ``ebreak`` keeps its exception priority (an illegal
  instruction, e.g. inside an ``frep`` window, traps normally).
* single step (``cause`` 4): after a resume with ``dcsr.step`` = 1 exactly one instruction
  enters execute (no interrupt is taken: ``stepie`` = 0); the next instruction that would
  enter execute becomes the halt point (``dpc`` = the PC that instruction has: ``pc + 4``,
  a jump or branch target, or the trap handler's first instruction when the stepped
  instruction trapped). Stepping ``frep`` executes ``frep`` and its whole body (the window
  rule), and the step completes when the loop has finished. A stepped ``wfi`` completes
  at once (it acts as ``nop``).

Priority when several causes meet at the same instruction, as in the specification's table
of the reasons for entering Debug Mode: halt request (3) over ``ebreak`` (1) over step (4).
The cause is decided when the halt point enters Debug Mode: if the registered halt request
is high then, ``dcsr.cause`` is 3, whether the request marked the instruction in decode or
rose while an ``ebreak`` (or the halt point that ends a step) waited in execute for the core
to be quiet. ``dpc`` is the halt point's PC in every case: the ``ebreak`` has not executed,
so after the resume it executes and, with ``ebreakm`` still set, enters Debug Mode again
with cause 1. A halt point that enters with cause 3 counts as a halt request for the FP
abort below. A pending interrupt is never taken on an
instruction marked as a halt point: Debug Mode has priority over interrupts, and
interrupts are masked while halted.

Halting sequence: the halt point waits in execute until the core is quiet: no scoreboard
entry, data-port queue and responses empty, multiplier, divider and stream configuration
port idle, the offload register empty with every credit back, and the FP subsystem idle
(registered, two cycles). Then ``dcsr.cause`` and ``dpc`` are written, fetch is stopped and
``halted`` rises. Loads, stores and offloaded FP instructions older than the halt point
complete; nothing younger starts. The halt point produces no commit trace record and does
not retire. A halt waits for an outstanding ``BARRIER`` read; a host write of
``BARRIER_MASK`` that removes the missing harts releases it.

FP subsystem and FREP on halt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FP subsystem runs on its own until it is idle, with one exception: on a halt request
(cause 3) while the FP sequencer holds an FREP loop (``frep_active``: a loop being captured
or replayed, or discard mode), the core raises the FP subsystem's debug abort
(``dbg_abort_i`` of ``nj_fpss``, a one-cycle pulse) from the registered halt request,
wherever the halt point is (two cycles after the request for a running loop), and again for
each ``frep`` the core still sends after that abort (one that waited in execute or was in
the offload register); body instructions the core offloads after an abort are discarded
with their loop, and so is the core's abort request when an instruction of that body traps
(custom instruction chapter, ``frep``): the FP subsystem becomes idle and the instructions
after the request execute. The abort acts as the FP subsystem chapter describes (CAUSE 4):
the loop and every offloaded FP instruction queued behind it that has not issued are
discarded (a discarded instruction with an integer result releases its destination without
writing it), instructions already issued complete, the stream units are flushed (their jobs
are cancelled), and ``nj_fpstat`` records ``ABORTED`` = 1, ``CAUSE`` = 4. The loop is not
resumed: after the resume the hart continues at ``dpc`` (after the loop body); FP registers
hold the results of the repetitions that issued before the abort.

On ``ebreak`` and step without a pending halt request no abort is raised: the FP subsystem
completes everything offloaded, including an FREP loop, before the hart reports halted. On
any cause, if the FP subsystem stays busy for 1024 consecutive cycles while a halt waits
(from the registered halt request, the stepped instruction's entry into execute or an
``ebreak`` reaching execute, until the entry), the abort is raised as above, and again
after every further 1024 busy cycles, so a halt always completes, also while execute waits
behind the FP subsystem (a ``fence``, an offload without a credit, an FP instruction
waiting for a stream element that never arrives; the halt point is then the instruction
after the one execute waited with). Without an FREP loop and without this time-out, halting
does not change the program's results.

For the model: a halt is visible as ``dbg_rsp.halted`` rising and ``dpc``; the FP
instructions a halt discarded are exactly the offloaded FP instructions that have no FP
issue trace record (``trace_fp_issue``) when ``halted`` rises; the integer commit trace has
no record for the halt point.

While halted
~~~~~~~~~~~~

The core clock runs (the clock-gate enable includes ``halted`` and ``haltreq``). No
instruction executes, no interrupt is taken (``mip`` still follows its sources), WFI is not
entered. ``mcycle`` counts unless ``dcsr.stopcount`` = 1 or ``mcountinhibit.CY`` = 1;
``minstret`` does not count (nothing retires). ``time`` keeps following ``mtime``
(``stoptime`` = 0: ``mtime`` is shared by all harts). Abstract register accesses are
executed one at a time by the core's debug unit: GPRs through the register file (second
read port, write port 0), CSRs through the CSR file's access port, FPRs and FP CSRs through the FP
subsystem's debug port (``nj_fp_dbg_req_t``: FP register file read port 0 and write port
B, FP CSR block), which answers from a register in the next cycle.

Resume
~~~~~~

On the resume request the core leaves Debug Mode: fetch restarts at ``dpc``, ``halted``
falls (the DM then sets the resume ack bit), and if ``dcsr.step`` is 1 the single step
begins. Privilege stays M (``dcsr.prv`` is fixed at 3). Nothing else changes: CSRs,
registers and the FP subsystem are as the debugger left them.

Core debug registers
~~~~~~~~~~~~~~~~~~~~

``dcsr`` (0x7B0), reset value ``0x4000_0403``:

=================  =======  ==============================================================
field (bits)       access   behaviour
=================  =======  ==============================================================
debugver (31:28)   R        4
ebreakvs (17),     R 0      no virtualization, S or U mode
ebreakvu (16),
ebreaks (13),
ebreaku (12)
ebreakm (15)       R/W      reset 0
stepie (11)        R 0      interrupts are disabled during a step
stopcount (10)     R/W      reset 1: ``mcycle`` does not count while halted. ``minstret``
                            never counts in Debug Mode or for an ``ebreak`` that enters it.
stoptime (9)       R 0      ``time`` is the cluster's shared ``mtime``
cause (8:6)        R        1 ebreak, 3 halt request, 4 step; reset 0
v (5)              R 0
mprven (4)         R 0      no ``mstatus.MPRV``
nmip (3)           R 0      no NMI
step (2)           R/W      reset 0
prv (1:0)          WARL 3   machine mode only; writes ignored
=================  =======  ==============================================================

``dpc`` (0x7B1): bits 31:2 R/W, bits 1:0 read 0 (IALIGN = 32); written on entry; not
reset (datapath register; a parked hart's entry writes it). ``dscratch0`` (0x7B2): R/W, not
reset, no function in the hart.

Reset of the core debug state: ``dcsr`` as above, not halted, no step pending. The core is
reset by the cluster reset (power-on or ``ndmreset``), never by ``dmactive``. If the DM is
reset (``dmactive`` = 0) while a hart is halted, the hart stays halted until a new resume
request (the specification leaves this open).

Latencies
---------

Cluster cycles from the level change at the hart's debug port (add the DMI crossing, about
7 SoC cycles, for the debugger's view). Measured in the core bench's debug sequences
(``dbg_seq``, ``dbg_frep``) and, for the debug module, the FP subsystem and the DMI, in the
designer's smoke benches:

============================================  ================================================
event                                         cycles
============================================  ================================================
halt request to ``halted``, running hart,     4 (register, the next instruction enters
FP subsystem idle                             execute as halt point, quiet check, entry)
halt request to ``halted``, hart in a         4 (the clock gate opens on the halt request)
clock-gated WFI
halt request to ``halted``, parked hart       2
halt request to the FP abort, FREP loop       2 (register, abort register), wherever the
running                                       halt point is
halt with an FREP loop: FP abort to FP        6, then the quiet check and entry (4)
subsystem idle
halt request to the FP abort, FP subsystem    1025 (register, 1024 busy cycles), then the
busy without an FREP loop                     drain and entry
abstract GPR, core CSR or debug CSR access    5 (``busy`` high)
abstract FPR or FP CSR access                 7 (``busy`` high)
resume request to ``halted`` low              1; the first instruction enters execute about
                                              4 cycles later on an L0 hit
DMI request offered to response valid         7 SoC cycles
============================================  ================================================

Verification hooks
------------------

Bound checkers in ``dv/assert/debug`` (``dv/assert/debug/assert.f``): DMI handshakes on both
sides (payload stable while valid and not ready, one request outstanding), the abstract
command handshake (``cmd_valid`` held until ``cmd_ack``, ``cmd_ack`` only after
``cmd_valid``, ``busy`` high while a command is outstanding, ``cmd_valid`` only to a halted
hart), and the one-hot (or empty) hart select of the command.

What was run
------------

* ``make lint`` (Verilator ``-Wall``, slang, Verible format) and ``make elab`` (Yosys) on
  both configurations with the debug module, Debug Mode and the new wiring: clean.
* Core bench (``dv/unit/core``, compared with Spike where the program allows): every
  earlier test passes; ``csr_impl`` now checks ``mcountinhibit``, ``time`` and ``timeh``;
  ``dbg_seq`` drives the core's debug port as the debug module does: halt of the parked
  hart (``dpc`` = boot address, ``dcsr`` value), halt request on a running loop (cause 3),
  GPR and CSR reads and writes, ``x0``, refusal of ``dscratch1`` and of a write to
  ``mhartid``, ``dscratch0``, ``ebreak`` with ``ebreakm`` (cause 1, ``dpc`` = the
  ``ebreak``), a single step (cause 4, ``dpc`` = the next instruction, exactly one
  instruction executed), halt in a clock-gated WFI (the ``wfi`` completes); the program
  checks what the bench saw. ``dbg_prio`` checks the entry priority at one instruction with
  ``ebreakm`` set: a halt request rising while the ``ebreak`` waits in decode (behind a
  divide stalled in execute) and one rising while the ``ebreak`` already waits in execute
  (for the divider) both give cause 3 with ``dpc`` = the ``ebreak``; resumed there, the
  ``ebreak`` enters with cause 1 and the same ``dpc``. Before the fix of the priority the
  second order gave cause 1. ``dbg_frep`` (with ``+fp_hold``: the bench's FP subsystem
  holds its credits behind a long ``frep`` or a stuck instruction until the debug abort)
  checks a step of ``frep`` (cause 4, ``dpc`` = the instruction after the body, none of it
  executed), an interrupt pending across ``frep`` (taken on the instruction after the
  body), and halt requests while execute waits behind the FP subsystem: a ``fence`` behind
  a stuck instruction (abort 1025 cycles after the request, halted 1031), a ``fence``
  behind a long FREP loop (abort 2, halted 9), an offload, a second ``frep``'s body or a
  second ``frep`` waiting for a credit behind one (abort 2, halted 14 to 19; two aborts
  for the second ``frep``), each with cause 3 and ``dpc`` by the entry rule.
* Designer smoke benches (build area, not in the suite): ``nj_debug`` alone with
  behavioural harts and two clocks (every ``dmcontrol``/``dmstatus`` field used here,
  ``hartsel`` width, nonexistent harts, have-reset and its acknowledge, halt, ``haltsum0``,
  32- and 64-bit reads, every ``cmderr`` case of the check table, ``cmderr`` W1C and the
  ignored command while it is set, ``transfer`` = 0, writes, resume and resume ack,
  ``ndmreset`` and ``ndmresetpending``, ``dmactive`` = 0); ``nj_fpss`` with its debug port
  (FPR writes and reads around an offloaded ``fadd.d``, FP CSR access with the old value
  returned) and the debug abort of a running ``frep.o`` loop (idle 6 cycles after the
  abort, ``nj_fpstat`` = ABORTED with CAUSE 4, partial result in the accumulator). All pass.
* Top-level designer smoke (a copy of the testbench with a DMI driver, build area,
  edge_main): during ``dot_fp64`` seed 7, hart 0 is halted over the DMI (``dmstatus``
  reset value ``0x000c0c83``, halt seen 13 cluster cycles after the ``dmcontrol`` write
  was sent), ``dcsr`` (cause 3), ``dpc``, ``sp``, ``misa``, ``nj_fpstat``, ``fcsr`` and
  the 64-bit ``f8`` are read, ``dscratch0`` is written and read back, ``haltsum0`` read,
  the hart resumed (resume ack); the test then passes its result checks and the lock-step
  scoreboard, so the halt did not change the program's results.
* Not run: the top-level debug tests of the test plan (the DMI agent and the tests are
  written by another team member from this chapter), FREP abort and single step through
  a whole core complex, ``ndmreset`` under traffic, sensor_node at the top level with
  the DMI driver.
