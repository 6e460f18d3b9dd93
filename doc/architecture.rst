Architecture overview
=====================

This chapter gives the cluster's structure and the decisions every unit shares. Each unit's
chapter gives its microarchitecture; :doc:`interfaces` gives the protocols between units.
The design follows the cluster organization of "Snitch: A Tiny Pseudo Dual-Issue Processor
for Area and Energy Efficient Execution of Floating-Point Intensive Workloads" (sections
"The Snitch Architecture" and "Stream Semantic Registers"), with our own encodings, register
map and microarchitecture.

Block diagram
-------------

::

   SoC domain (soc_clk_i)  |  cluster domain (clk_i)
                           |
   AXI4 slave 64 b  --[CDC bridge]--> narrow AXI interconnect --+--> AXI-to-TCDM ---------+
   AXI4 master 64 b <-[CDC bridge]--- (managers: host, L1       +--> control block       |
                           |           refill, core external)   +--> DMA front end       |
   AXI4 DMA 512 b   <-[CDC bridge]--- DMA engine (queue, 3-D rows, bursts, realignment)  |
   DMI              --[handshake]--> debug module (halt, resume, step, abstract access)  |
   Q-channel, rtc_i <-[sync]--> power controller (host gate, drain monitors, QACTIVE,    |
                           |    mtime on soc_clk_i, Gray-coded to the control block)     |
   irq_ext_i        --[sync]--> control block: wake, EOC, MSIP, mtime/mtimecmp,          |
                           |    barrier, counters                                        v
                           |  core complex x NumHarts                    TCDM crossbar,
                           |   nj_core --offload--> nj_fpss (nj_fpu)      RR with aging,
                           |   nj_l0 --> nj_l1_icache (refill over AXI)   2-cycle latency
                           |   data port (core + FP LSU) ----------------->  |
                           |   stream units 0..S-1 ----------------------->  v
                           |                                      banks: 512 x 72 SRAM,
                           |   DMA lanes x L, AXI-to-TCDM ------->  SECDED, RMW, AMO, LR/SC

Configurations
--------------

One design, scaled by one record in ``nj_cfg_pkg``:

=====================================  ===================  ======================
parameter                              edge_main            sensor_node
=====================================  ===================  ======================
harts                                  8                    2
FLEN, FPU formats                      64: FP64, FP32,      32: FP32
                                       2xFP32 SIMD
streams per core, dimensions, FIFO     3, 4-D, 4            2, 2-D, 2
repetition buffer entries              16                   4
TCDM size, banks                       128 KiB, 32          32 KiB, 8
L1 instruction cache                   8 KiB, 4-way         2 KiB, 2-way
L0 per core                            4 lines of 32 B      4 lines of 32 B
DMA width, lanes, outstanding R/W      512 b, 8, 16/8       128 b, 2, 4/4
TCDM crossbar ports                    41                   9
=====================================  ===================  ======================

Clocks and resets
-----------------

Two domains: ``clk_i`` (cluster, 500 MHz) and ``soc_clk_i`` (SoC faces of the AXI bridges,
400 MHz). Gated leaves of ``clk_i`` (per core complex: integer core, FPU, stream units) go
through ``nj_tech_clk_gate``; their enables come from ungated logic and levels only. Every
crossing uses a common cell: ``nj_cdc_fifo`` per AXI channel, ``nj_cdc_sync`` for levels,
``nj_cdc_handshake`` for the debug module interface. Each domain has an ``nj_rst_sync``.

Address map
-----------

The cluster occupies 1 MiB at ``Cfg.ClusterBase`` (0x1000_0000 in both shipped
configurations). Cores and host see the same map.

==============  ==============  ===================================================
offset          size            target
==============  ==============  ===================================================
0x0_0000        512 KiB         TCDM; beyond the implemented size: error response
0x8_0000        4 KiB           control block (:doc:`registers`)
0x8_1000        4 KiB           DMA front end (:doc:`dma`)
0x8_2000        rest            reserved: DECERR
outside                         narrow AXI master to the SoC
==============  ==============  ===================================================

Code is not executed from the control block or the DMA window: a refill there reads the
registers, with their read side effects.

Error routing
-------------

===============================================  ============================================
error                                            reported as
===============================================  ============================================
illegal instruction, misaligned or unmapped      precise exception in the core
refill error                                     precise instruction access fault, on
                                                 execution only
single-bit ECC                                   corrected; counter
uncorrectable ECC on a core load                 bus-error interrupt, logged in a CSR
uncorrectable ECC on a stream word               entry flag, fault on pop only, FP abort
uncorrectable ECC on a host read                 AXI SLVERR
host access outside the window                   AXI DECERR
bad stream configuration                         stream error status, nothing accessed
===============================================  ============================================
