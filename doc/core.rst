Integer core (``nj_core``)
==========================

``nj_core`` is the integer core of a core complex: RV32IMA with Zicsr, machine mode only,
single issue, in order, three stages. It decodes every instruction, executes the integer
ones and offloads FP instructions, FP CSR accesses, the stream-semantics enable and abort
CSRs and ``frep`` to the FP subsystem. Custom encodings and CSRs are in the chapter
"Custom instructions and CSRs"; the protocols of its ports are in "Unit interfaces".

Files (``rtl/core/core.f``):

===============================  ==========================================================
file                             content
===============================  ==========================================================
``nj_core_pkg.sv``               core-internal types: decoded instruction, enums, CSR
                                 numbers
``nj_core.sv``                   top: decode/execute register, stage and unit instances,
                                 register-file and CSR access muxes of Debug Mode
``nj_core_fetch.sv``             fetch stage: PC, park, redirects, fetch/decode register
``nj_core_decoder.sv``           instruction decoder (combinational)
``nj_core_decode.sv``            decode stage: bypass, hazards, interrupt insertion,
                                 static prediction
``nj_core_regfile.sv``           31 x 32 flop register file, two read and two write ports
``nj_core_scoreboard.sv``        busy bit per register and count of outstanding entries
``nj_core_exec.sv``              execute stage: operand and result muxes, address adder,
                                 and the instances of the ALU, execute control, data port,
                                 CAQ, multiplier, divider, offload and stream configuration
                                 registers, sync skid buffer and late write-back arbiter
``nj_core_alu.sv``               ALU and branch comparator
``nj_core_exec_ctrl.sv``         execute-stage control: exceptions, stalls, commit, fence,
                                 WFI, ``frep`` body window
``nj_core_csr.sv``               CSR file, trap entry and return, interrupts, counters
``nj_core_lsu.sv``               data-port request queue, target demux, responses
``nj_core_caq.sv``               consistency address queue of offloaded FP memory accesses
``nj_core_mul.sv``               two-stage multiplier
``nj_core_div.sv``               iterative radix-2 divider
``nj_core_wb.sv``                late write-back arbiter
``nj_core_offload.sv``           offload register, credits, synthetic abort
``nj_core_scfg.sv``              stream configuration request and read-data registers
``nj_core_status.sv``            registered sleep, status, performance and trace outputs
``nj_core_debug.sv``             Debug Mode: halt points, ``dcsr``, ``dpc``, ``dscratch0``,
                                 single step, FP debug abort, abstract register accesses
===============================  ==========================================================

Pipeline
--------

::

   F (fetch)            D (decode)                         E (execute)
  +-----------+  IF/ID  +------------------------------+   D/E   +-------------------------+
  | pc_f reg  |-------->| decoder, regfile read,       |-------->| ALU, branch resolution, |
  | L0 lookup |  reg    | bypass (E result, late wb),  |  reg    | address generation and  |
  | (same     |         | scoreboard check, static     |         | check, CSR, mul stage 1,|
  |  cycle)   |         | prediction (target adder),   |         | div start, offload,     |
  +-----------+         | offload classification       |         | memory request push,    |
       ^                +------------------------------+         | exceptions, commit      |
       |  predicted-taken / jal redirect (1 bubble)              +-------------------------+
       +---------------------------------------------------------------- E redirect:
                         mispredict, jalr, trap, mret, fence.i (2 bubbles)

  late write-back (own regfile write port):
    load/AMO/LR/SC response reg ---+
    multiplier stage 2 result  ----+--> fixed-priority arbiter --> regfile write, D bypass,
    divider result ----------------+                               scoreboard release
    stream configuration read -----+
    sync response (skid buffer) ---+

* **Fetch.** ``pc_f`` leaves a register as ``fetch_req_o.addr``; the L0 answers in the same
  cycle. A hit is written into the fetch/decode register when that register is empty or
  its instruction moves to execute, and ``pc_f`` advances by 4. On a miss the core holds
  ``pc_f`` and retries. ``fetch_req_o.valid`` is low while parked, while ``fence.i``
  flushes the instruction caches and while Debug Mode holds fetch; it is a register loaded
  with the next cycle's value (the park flag's and the two holds' next states), and the
  park flag that ``status_o.parked`` shows has a flop of its own that drives nothing else,
  so both leave the core straight from flops. A hit that cannot be taken is simply
  presented again.
* **Decode.** The decoder produces a registered record: operation, operand selects,
  immediate, register fields, whether ``rd`` is written in execute ("early") or by the
  late write-back ("late": loads, AMO, LR, SC, multiply, divide, ``scfgr``, offloads with
  integer result), and the offload class. Operands are read from the register file with
  bypasses; the predicted target (``pc_d + imm``) is computed here.
* **Execute.** One instruction at a time. An instruction commits in execute when none of its
  stall conditions hold: early results write the register file at the end of the cycle,
  late ones set their scoreboard bit; memory requests are pushed into the data-port queue,
  offloads into the offload register, stream configuration accesses into the stream
  configuration register. All stall conditions of execute come from registers of the core.

Static prediction and branch penalty
------------------------------------

=======================================  ==================================================
case                                     bubbles
=======================================  ==================================================
not-taken forward branch (predicted      0
not taken, correct)
taken backward branch (predicted taken   1 (redirect from decode)
in decode, correct)
``jal``                                  1 (redirect from decode)
mispredicted branch (either direction)   2 (redirect from execute)
``jalr``                                 2 (target computed in execute)
trap entry, ``mret``, ``fence.i``        2 plus the wait of the instruction
=======================================  ==================================================

A conditional branch is predicted taken when its immediate is negative. A predicted target
or a ``jal`` target that is not 4-byte aligned is not followed in decode; execute raises the
instruction-address-misaligned exception (``mtval`` = target) when the jump is taken.

Hazards, bypasses and latencies
-------------------------------

Bypass sources of a decode-stage operand, highest priority first:

1. the early result of the instruction in execute that commits in this cycle (ALU,
   ``lui``, ``auipc``, ``jal``/``jalr`` link address, CSR read);
2. the late write-back port's write of this cycle;
3. the register file.

Decode stalls (a bubble enters execute) when:

* a source register (``rs1``, ``rs2`` as used) has its scoreboard bit set and the late
  write-back does not write it in this cycle;
* a source register is the late destination of the instruction in execute;
* WAW: the instruction writes ``rd`` (early or late) and ``rd`` is busy in the scoreboard,
  or is the late destination of the instruction in execute (a late result must never
  overwrite a younger value);
* execute is stalled.

Latencies (cycles from the producer in execute to the earliest dependent instruction in
execute; 1 means back to back):

============================================  ==========================================
producer                                      latency
============================================  ==========================================
ALU, CSR read, link address                   1
multiply (``mul``, ``mulh``, ``mulhsu``,      3 (stage 1: four 16x16 partial products;
``mulhu``)                                    stage 2: sum; then the write-back port)
divide, remainder                             35 (1 start, 32 iterations, 1 sign fix,
                                              1 write-back)
TCDM load, AMO, LR, SC (no bank conflict)     5: request register (+1), grant (+1),
                                              response two cycles after grant, input
                                              register, write-back
peripheral or external load                   3 plus the port's response time
offloaded instruction with integer result     when the sync response is written
============================================  ==========================================

The multiplier accepts one operation per cycle. The divider holds one operation; a second
divide waits in execute until the first has written back.

Scoreboard
----------

A busy bit per integer register and a counter of outstanding entries. An entry is allocated
when an instruction with a late result commits in execute (loads, AMOs, LR, SC, multiply,
divide, ``scfgr``, offloaded instructions with ``int_result``) and released when the late
write-back writes its register, or when a sync response with ``discard`` names it. An
instruction with a late result stalls in execute while ``Cfg.ScoreboardDepth`` entries are
outstanding. Because of the WAW rule at most one entry per register exists, so the
register number identifies the entry.

Late write-back arbiter
-----------------------

Fixed priority: memory response (it cannot wait: the response is captured into an input
register every cycle), multiplier, divider, stream configuration read, sync. Each of the
lower sources holds its result in a register until granted; the sync path enters through a
two-entry skid buffer whose registered ``ready`` is ``sync_ready_o``. A write-back writes
the register file, feeds the decode bypass, releases the scoreboard bit and emits a
``trace_int_wb_o`` record in the same cycle.

Data port
---------

Execute computes ``rs1 + imm``, checks alignment and the address map, and pushes the
request into a two-entry queue whose head register drives the port (``tcdm_req_o``,
``periph_req_o`` or ``ext_req_o`` by target). Each port's ``req_valid`` is a register as
well, loaded with the head's next state (the entry that becomes the head, its CAQ check,
and the outstanding count and target after this cycle's pop and response), so a request
leaves the core from registers only: the TCDM byte enables, placed in the 64-bit word by
``addr[2]``, are formed at the push and held in the queue entries beside the 32-bit ones.
``gnt``/``ready`` only pop the queue; execute stalls on the queue's registered full flag. A
metadata queue of four entries (``MemOutstanding``) holds destination, size, sign, address
and target of every access from push to response; execute also stalls when it is full.

Targets, by byte address ``a`` and ``Cfg.ClusterBase`` (window = ``a[31:20]`` equals the
base's bits ``[31:20]``, ``off`` = ``a[19:0]``):

============================================  ==============================================
address                                       target
============================================  ==============================================
window, ``off < Cfg.TcdmBytes``               TCDM: word address ``off[18:3]``, byte enables
                                              and write data on the half selected by
                                              ``off[2]`` (write data is replicated in both)
window, ``Cfg.TcdmBytes <= off < 0x8_0000``   access fault
window, ``0x8_0000 <= off < 0x8_2000``        peripheral port (byte address)
window, ``off >= 0x8_2000``                   access fault
outside the window                            external path (byte address)
============================================  ==============================================

AMO, LR and SC are legal only for TCDM addresses (access fault otherwise); FP loads and
stores likewise (checked in the core, then offloaded with the checked address).

Demux ordering: the head request is presented only when its target equals the target of the
outstanding requests, or nothing is outstanding; the peripheral port has at most one request
outstanding. Responses therefore return in request order. Every response is captured in the
core's input register, aligned (byte, half, word extraction and sign extension; AMO and LR
take the addressed half; SC writes ``sc_fail``) and written back. A TCDM response is taken
in the cycle a two-stage record of the core's own TCDM grants marks (the port's fixed
latency of two cycles), not on ``tcdm_rsp_i.valid``: the response, which arrives late in
its cycle, then passes only the input register's source select, whose control (the record
and the 32-bit ports' valids) is early. The bound checker asserts that ``tcdm_rsp_i.valid``
equals the record.

TCDM requests carry ``hart`` = ``hart_id_i[2:0]`` (the hart index when the hart-ID base is
a multiple of 8; the core complex may override the field with its own index).

Consistency address queue: ``CaqDepth`` = 8 entries (``nj_pkg::CaqDepth``) of TCDM word
addresses, pushed when an FP load or store is offloaded and retired in offload order. The
head's word address is compared with all live CAQ entries every cycle (an entry moving up
from the skid register as it moves) and the result enters the port valid registers, so a
blocked head is not presented and a retirement releases it one cycle later. An FP load or
store offload stalls in execute while the CAQ is full or while the data-port queue holds any
request (so an older core store reaches the TCDM before a younger FP access). Retirements
arrive as a level, ``caq_retire_cnt_i`` (``CaqCntWidth`` = 4 bits, wrapping): the count of
FP loads and stores the FP subsystem has completed or discarded by an abort, kept by the core
complex in the ungated clock domain. The CAQ's head is that count and its tail the wrapping
count of pushes; the entries between them are live. The FP subsystem releases a discard into
the count only while its LSU is idle, so an entry is never retired before every older access
has completed.

An ``err`` response on a core load, store or AMO is imprecise: the load still writes its
(undefined) data; the error is logged in ``nj_memerr``/``nj_memerr_addr`` and sets the
core's bus-error pending bit (``mip`` bit 17, OR-ed with ``irq_i[17]``).

Offload
-------

The offload register (``offload_valid_o``, ``offload_req_o``) is loaded when an offloaded
instruction commits in execute, which needs a free credit (``Cfg.OffloadDepth`` credits at
reset; one consumed per offload, one returned per increment of ``offload_credit_cnt_i``)
and an empty offload register or one being sent. ``op_a``: the value of ``rs1``, the checked
address for FP loads and stores, the write operand for CSR instructions (``rs1`` value or
``uimm``); ``op_b``: 0 (no offloaded instruction reads an integer ``rs2``: FP stores take
their data from the FP register file and the ``rs2`` field of ``frep`` is the body length).
``int_result`` as in the custom chapter; it allocates the scoreboard entry of ``rd``.
``perf_o.offload_stall`` is high in each cycle an offload waits for a credit. ``mstatus.FS``
becomes Dirty when any offload other than an FP store or an FP CSR read without write
commits (conservative, as the privileged specification permits).

Gated clock and credits: the core clock may stop in WFI while the FP subsystem still works,
so returned credits and CAQ retirements reach the core as levels, never as pulses.
``offload_credit_cnt_i`` is the wrapping count (``$clog2(Cfg.OffloadDepth) + 1`` bits) of
credits the FP subsystem has returned, kept by the core complex in the ungated domain; the
core counts the offloads it sends, and the difference is the number of instructions the FP
subsystem holds (never more than ``Cfg.OffloadDepth``, so the wrapping difference is exact).
A credit is free while that difference is below ``Cfg.OffloadDepth``. Whatever the FP
subsystem returns while the core clock is stopped is seen at the next enabled edge; no
resynchronization is needed.

The ``frep`` body window: after ``frep`` commits, the next ``blen + 1`` committed
instructions must be body instructions; interrupts are not taken while the window is open
(or while ``frep`` is in execute). Decode's view of the window closes in the cycle the last
body instruction is in execute (a registered flag: one body instruction left), so the
instruction after the body can take an interrupt or become a halt point as it enters
execute. A non-body instruction in the window traps as illegal;
the core then sends the synthetic abort offload before any later offload.

Stream configuration
--------------------

``scfgw`` and ``scfgr`` load the stream configuration register in execute (address from
``rs2``, stream index ``rs2[6:5]``, register ``rs2[4:0]``; write data ``rs1``). The
register drives ``scfg_valid_o`` until ``scfg_ready_i``. A read's data (``scfg_rsp_i``, one
cycle after acceptance) is held for the late write-back. One read is outstanding at a time;
execute stalls a further ``scfgr``/``scfgw`` while the register is full or a read is
outstanding. A stream index at or beyond ``Cfg.NumStreams`` completes in execute (read
returns 0 as an early result).

Fences and WFI
--------------

* ``fence`` waits in execute until the data-port queue and metadata queue are empty, the
  offload register is empty, all credits are back, and ``fpss_idle_i`` and
  ``streams_drained_i`` (registered in the core on arrival) have both been high for two
  consecutive cycles (covering the FP subsystem's registered status after the last
  offload).
* ``fence.i`` waits until the data-port accesses have completed, then holds
  ``fetch_flush_o`` high until ``fetch_flush_done_i`` pulses, and refetches from the next
  instruction.
* ``wfi`` commits in execute and sets the WFI state: nothing moves from decode to execute
  until ``(mip & mie) != 0`` (independent of ``mstatus.MIE``). With ``mstatus.MIE`` set
  the wake interrupt is then taken on the next instruction (``mepc`` = ``wfi`` + 4).
  ``sleep_o`` (a register) is high in the WFI state while no enabled interrupt is pending,
  the scoreboard is empty, the data-port queues are empty, the divider and multiplier are
  idle, no stream configuration access is pending and execute is empty. Offloaded FP work
  may continue while the core sleeps. ``status_o.sleeping`` is ``sleep_o``: the control
  block and the power controller see a hart asleep only once its data-port accesses have
  completed.
* Wake latency (clock running): ``irq_i`` rising at cycle 0 is registered at edge 1;
  the instruction after ``wfi`` enters execute as an interrupt at edge 2; the handler's
  first instruction is fetched at cycle 3 and enters execute at edge 5 on an L0 hit.

Park
----

After reset the core is parked: ``status_o.parked`` is high and fetch is off. When it sees
``hart_ctrl_i.run`` it loads ``pc_f`` with ``hart_ctrl_i.boot_addr`` and starts (a debug
halt request also ends the park, see Debug Mode). The clock
may be gated while parked or sleeping; no state depends on a pulse in those states.

Exceptions
----------

Decided in execute, before the instruction changes any state and before any younger
instruction executes. The trap writes ``mepc`` (the instruction's PC), ``mcause``,
``mtval``, ``mstatus`` (``MPIE`` = ``MIE``, ``MIE`` = 0, ``MPP`` = M), kills decode and
fetch and redirects to ``mtvec``. Priority within one instruction, highest first:

=====  ==================================  ============================  ==================
code   exception                           condition                     ``mtval``
=====  ==================================  ============================  ==================
1      instruction access fault            fetch response ``err``        PC
2      illegal instruction                 unknown or malformed          instruction word
                                           encoding, CSR rules, FP with
                                           ``FS`` = Off, invalid
                                           rounding mode, non-body
                                           instruction in an ``frep``
                                           window
0      instruction address misaligned      taken jump or branch to a     target
                                           target not 4-byte aligned
3      breakpoint                          ``ebreak``                    PC
11     environment call from M             ``ecall``                     0
4, 6   load, store/AMO address misaligned  address not aligned to the    address
                                           access size (FP too; AMO,
                                           LR, SC need 4)
5, 7   load, store/AMO access fault        address map above             address
=====  ==================================  ============================  ==================

CSR rules for illegal instruction: unimplemented address; a write (``csrrw*`` always,
``csrrs*``/``csrrc*`` with non-zero ``rs1``/``uimm``) to a read-only address (bits
``[11:10]`` = ``11``); FP CSRs, ``nj_ssr`` and ``nj_fpstat`` with ``FS`` = Off.

Rounding mode: the core keeps an exact copy of ``frm`` (see the custom chapter); a static
mode of 5 or 6, or the dynamic mode while the copy holds 5, 6 or 7, is illegal.

Interrupts
----------

``mip`` = registered ``irq_i`` with bit 17 OR-ed with the core's memory-error pending bit.
An interrupt is taken when ``mstatus.MIE`` and ``(mip & mie) != 0``, on the next valid
instruction that moves into execute; that instruction does not execute and ``mepc`` is its
PC. No interrupt is inserted inside an ``frep`` window, or behind a CSR instruction,
``mret`` or ``frep`` in execute (their effect on the enables is seen first); ``mip`` is
``irq_i`` registered once. Priority, highest first: MEI (11), MSI (3), MTI (7), then
the local interrupts 19 (cluster wake), 18 (DMA), 17 (bus error), 16 (FP idle). ``mcause``
= ``0x8000_0000 | code``. ``mtvec`` mode 0 (direct) and 1 (vectored: interrupts jump to
``base + 4 * code``, exceptions to ``base``); mode bit 1 reads 0.

CSRs
----

=========  ==================  ======  ==================================================
address    name                access  notes
=========  ==================  ======  ==================================================
0x001      fflags              RW      offloaded
0x002      frm                 RW      offloaded (copy kept in the core)
0x003      fcsr                RW      offloaded (copy of bits 7:5 kept)
0x300      mstatus             RW      MIE (3), MPIE (7), MPP (12:11) reads 11, FS
                                       (14:13) writable, SD (31) = FS is Dirty
0x301      misa                RW      writes ignored; MXL = 1, A, F, I, M, X, and D
                                       when ``Cfg.Flen`` = 64
0x304      mie                 RW      bits 3, 7, 11, 16..19 writable
0x305      mtvec               RW      base (31:2), mode bit 0
0x310      mstatush            RW      reads 0, writes ignored
0x320      mcountinhibit       RW      CY (0) stops ``mcycle``, IR (2) stops ``minstret``;
                                       TM (1) and the other bits read 0; reset 0
0x340      mscratch            RW
0x341      mepc                RW      bits 1:0 read 0
0x342      mcause              RW      interrupt bit 31 and code 4:0
0x343      mtval               RW
0x344      mip                 RW      writes ignored (all bits are levels)
0x7C0      nj_ssr              RW      offloaded
0x7C1      nj_fpstat           RW      offloaded
0x7C2      nj_memerr_addr      RW      writes ignored
0x7C3      nj_memerr           RW      any write clears every field (custom chapter)
0xB00      mcycle              RW      low half of the 64-bit cycle counter
0xB02      minstret            RW      low half of the 64-bit retired-instruction counter
0xB80      mcycleh             RW
0xB82      minstreth           RW
0xC00      cycle               RO      alias of mcycle
0xC01      time                RO      ``mtime_i[31:0]`` (the control block's ``mtime``)
0xC02      instret             RO      alias of minstret
0xC80      cycleh              RO
0xC81      timeh               RO      ``mtime_i[63:32]``
0xC82      instreth            RO
0xF11      mvendorid           RO      0
0xF12      marchid             RO      0
0xF13      mimpid              RO      1
0xF14      mhartid             RO      ``hart_id_i``
=========  ==================  ======  ==================================================

Reset values: ``mstatus`` 0 (``FS`` Off, ``MIE`` 0), ``mie`` 0, ``mtvec`` 0, ``mcause``
0, counters 0, the ``frm`` copy 0, the memory-error log clear; ``mepc``, ``mtval`` and
``mscratch`` are not reset (``mepc`` holds bits 31:2 only, so bits 1:0 read 0 and the
``mret`` target is aligned before its first write).

Any other address is illegal: PMP is not implemented, and the debug CSRs ``dcsr``,
``dpc`` and ``dscratch0`` (``0x7B0`` to ``0x7B2``) are reachable only through the debug
module's abstract commands (debug chapter), so an M-mode access to them is illegal, as is
``dret``. ``mcycle`` counts every cycle the core clock runs, unless ``mcountinhibit.CY`` is
set or the hart is halted with ``dcsr.stopcount`` set; ``minstret`` counts every committed
instruction (including offloaded ones, excluding trapping ones and the ``ebreak`` that
enters Debug Mode) unless ``mcountinhibit.IR`` is set. A CSR write to a counter takes
precedence over that cycle's increment. A write of one half replaces that half's update; an
instruction that writes ``minstret`` or ``minstreth`` is not counted in either half. Implementation: a cycle's counter update (the write
of a half, the two increments) is registered and applied to the counter registers in the
next cycle, and a read returns the counters with the registered update applied (a selection
among registers, each half holding its value plus one), so reads and the counting are as
if each update took effect at the end of its own cycle, while the late commit and retire
conditions end in the update register instead of a carry chain. ``time``/``timeh`` read
``mtime_i``, a level the core complex receives from the control block; the two halves are
read by separate instructions (software reads ``timeh``, ``time``, ``timeh`` again to detect
a carry).

Debug Mode
----------

Specified in the debug chapter; summary of the core's side. Ports: ``dbg_req_i`` and
``dbg_rsp_o`` (``nj_dbg_req_t``/``nj_dbg_rsp_t`` to and from the debug module, levels),
``fp_dbg_req_o``/``fp_dbg_rdata_i`` (the FP subsystem's debug port), ``frep_active_i`` and
``fpss_dbg_abort_o`` (FP debug abort), ``mtime_i``.

* Halt points: a registered halt request, or the end of a single step, marks the next
  instruction that moves from decode into execute (``de.dbg``; not inside an ``frep``
  window, before interrupts, regardless of hazards or a fetch error). ``ebreak`` with
  ``dcsr.ebreakm`` is a halt point in execute. A halt point neither traps nor commits: it
  waits in execute until the core is quiet (scoreboard empty, data port idle, multiplier,
  divider and stream configuration idle, all offload credits back, FP subsystem idle for
  two registered cycles), then writes ``dpc`` (its PC) and ``dcsr.cause`` (3 if the
  registered halt request is high at entry, also for an ``ebreak`` or a step's halt point
  it reached while waiting; else 1 for an ``ebreak``; else the cause of the mark), as the
  specification's priority of entry causes requires, redirects fetch (which
  discards fetch and decode) and sets the halted state. A halt request also ends WFI.
  A parked hart with a halt request enters Debug Mode at once with ``dpc`` = the boot
  address and leaves the park state.
* Halted: fetch is held (``fetch_req_o.valid`` low), the core clock stays on (the core
  complex's enable includes ``dbg_rsp_o.halted`` and ``dbg_req_i.haltreq``). The debug unit
  executes abstract accesses: GPR reads through the second register-file read port and
  writes through write port 0, CSR accesses through the CSR file's access port (address,
  operation ``csrrw``, write data muxed from the debug unit while halted), FPRs and FP CSRs
  through the FP subsystem's debug port.
* Resume: a rising ``resumereq`` redirects fetch to ``dpc``; with ``dcsr.step`` one
  instruction enters execute (no interrupt is inserted while stepping) and the next one is
  marked as a halt point.

Commit trace
------------

``trace_int_o`` (registered) has one record per instruction that commits or traps in
execute: PC, instruction, ``trap``, ``rd_we``/``rd``/``rd_data`` for early results and
``rd_late`` for late ones. ``trace_int_wb_o`` has one record per late write-back. An
interrupt is reported as a record with ``trap`` set for the instruction it displaced.

Timing
------

Target 2.0 ns at the ASAP7 slow corner. Long paths by design: execute address adder and
address-map check into the data-port queue and the trap redirect; the decode scoreboard
check into the stage enables; the multiplier's 17x17 partial products (stage 1) and their
sum (stage 2).

Result of ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/core/config.mk synth`` (Yosys
with the slang front end, ``-noabc`` as the flow settings require, edge_main
configuration) timed with OpenSTA (``syn/core/sta_core.tcl``, slow-corner NLDM libraries,
ideal clock, no wire load, 30 % of the period as delay on every port):

=========================================  =============================================
item                                       value
=========================================  =============================================
cells, area                                31 690 cells, 3 958 um^2 (29 % sequential)
worst path                                 instruction in execute (commit decision) to
                                           the ``minstreth`` increment select: +295 ps
execute redirect (address adder, address   +338 ps
check, trap or jalr target) into ``pc_f``
WNS / TNS                                  0 / 0
=========================================  =============================================

Restructured after the first runs: the address and ``jalr`` target got their own adder
(no ALU operand mux in front of the address check), each counter half keeps its value plus
one in a register (the late commit only selects it; before, the commit condition ended up
in the carry chain and ``minstreth`` missed by 43 ps), and ``fpss_idle_i`` and
``streams_drained_i`` are registered before the ``fence`` condition.

Placement and routing were not run for the core alone; wire delays will reduce these
margins.

Data port against the layout budgets (``syn/pnr/nj_core/nj_core.sdc``: the request out by
400 ps, the grant in at 1600 ps, the response in at 1800 ps): every request field and
``req_valid`` leaves a register, so the data-port mux of the core complex adds only its own
select (one gate from its registered preference and the two request valids); the grant
selects between two precomputed next states of the queue control; the response's data
pass one source select on their way into the input register, and ``tcdm_rsp_i.valid``
drives nothing. Measured with ``syn/part/sta.tcl`` on the synthesized netlist of the
``nj_core`` layout partition (sensor_node, slow corner, before placement): the response
path at +128.9 ps (was -69.1 ps on 69 endpoints, from ``tcdm_rsp_i.valid`` through the
input register's enable and source select), the grant paths at +113.9 ps (was +66.0 ps),
the partition's worst path at +19.3 ps (``caq_retire_cnt_i`` through the execute stall
into ``minstret``, unchanged), 34,564 cells (was 34,520). With the counters' registered
update (CSR section) the same check gives +105.9 ps (worst: ``tcdm_gnt_i`` into the
LSU's queue registers; the counters at +317 ps), 34,743 cells, 4,404 um2. The
insertion-delay screen of the layout flow (250 ps of clock latency on every register,
integration guide) found six outputs through logic after their flops (-77.8 ps:
``fetch_req_o.valid``, ``status_o.parked``, four TCDM byte enables); with the valid and
the byte enables from registers and the status's park flag on a flop of its own it finds
none (worst ``tcdm_req_valid_o`` +17.3 ps). In the edge_main core complex
(``make synth CFG=edge_main SYN_PART=nj_core_complex``, the integration guide's TCDM
budgets): the data port's request outputs at +171.8 ps (was -37.3 ps on 107 endpoints,
due at 500 ps), the port's grant into the core at +131.0 ps, its response at +228.9 ps;
the partition's worst path is now a stream unit's request output (+95.1 ps). The
load-to-use latency is unchanged, and so are the cycle counts of the README's kernels
(``dot_fp64``, ``gemm``, ``axpy``, ``spmv`` at both configurations, ``wake_latency`` at
edge_main).

Verification run by the designer
--------------------------------

Two smoke benches in ``build/core/smoke`` (not part of the test suite; the unit and ISA
tests are written by others from this chapter), each from random initial state with the
bound assertions of ``dv/assert/core``:

* ``run.sh``: arithmetic, a backward-branch loop, store and load, load-use, ``mul``,
  ``div``, ``rem``, ``mulhu``, ``ecall`` and a misaligned load into the handler and back
  with ``mret``, byte loads and stores with sign extension, ``jal``/``jalr``, an FP
  instruction with ``FS`` Off, offload of ``fadd.d`` and ``feq.d`` with a sync result and
  its dependent, ``scfgw``/``scfgr``, ``mhartid``, WFI woken by MSI (measured: the handler's
  first instruction is in execute 5 cycles after ``irq_i`` rises), final WFI and sleep.
* ``run2.sh``: AMO add, swap and min (both word halves), LR/SC success and failure, the
  peripheral and external ports with random ready and latency, access faults (reserved
  window, beyond the TCDM, AMO to the peripheral window, FP load outside the TCDM),
  misaligned ``jalr`` target and store, malformed custom-1, rounding modes 5 and dynamic
  with ``frm`` = 7 through ``frm`` and ``fcsr`` writes, an illegal instruction in an
  ``frep`` body (synthetic abort offload checked), CAQ ordering of a core load behind an FP
  load of the same word, the imprecise memory-error log and ``mip`` bit 17, divide
  overflow and division by zero, ``mulh``/``mulhsu``, ``ebreak``, ``fence`` against a busy
  FP subsystem, ``fence.i`` flush handshake, a vectored FP-idle interrupt, nine
  integer-result offloads (the scoreboard fills; one sync response is a ``discard``), and
  WFI with FP work in flight under a clock gate as in the core complex (eight credits
  returned while gated, counted in the ungated domain, then ``fence``).

Both pass on seeds 1 to 12 (``SEED=n``). They live in the build area and are not part of
the suite.
