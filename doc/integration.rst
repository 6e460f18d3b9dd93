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
``test_mode_i``            in     static        bypasses reset synchronizers, opens clock gates
``hart_id_base_i[31:0]``   in     static        ``mhartid`` of hart 0; hart h reads base + h
``s_axi_*``                --     soc_clk_i     AXI4 subordinate, 64-bit data, 32-bit address,
                                                4-bit ID, INCR/FIXED/WRAP, narrow transfers
``m_axi_*``                --     soc_clk_i     AXI4 manager, 64-bit, 8-bit ID: instruction
                                                refills outside the window and the cores'
                                                external loads and stores
``d_axi_*``                --     soc_clk_i     AXI4 DMA manager, ``Cfg.DmaDataWidth`` data,
                                                4-bit ID (always 0), INCR bursts of the bus
                                                size inside 4 KiB pages (:doc:`dma`)
``irq_ext_i[N-1:0]``       in     async level   external interrupt per hart (``mip.MEIP``)
``rtc_i``                  in     async         real-time clock; ``mtime`` counts its rising
                                                edges (at most ``clk_i``/4)
``irq_eoc_o``              out    clk_i         end of computation (all woken harts done)
``irq_dma_o``              out    clk_i         DMA completion (any transfer; ``IRQ_ENABLE``)
``irq_err_o``              out    clk_i         error summary (uncorrectable ECC)
``qreqn_i`` ... ``qactive_o``  --  soc_clk_i     AMBA Q-channel; this release never accepts
                                                (``qacceptn_o`` = 1, ``qdeny_o`` = 0,
                                                ``qactive_o`` = 1): do not gate the cluster
``dmi_*``                  --     soc_clk_i     debug module interface; idle in this release
``mbist_*``                --     clk_i         MBIST access to the banks; idle in this release
=========================  =====  ============  ==============================================

The three interrupt outputs are levels in the cluster clock domain; synchronize them on the
SoC side.

Clocks, resets and crossings
----------------------------

* ``clk_i`` and ``soc_clk_i`` are asynchronous to each other. Crossings: one gray-pointer
  asynchronous FIFO per AXI channel (``nj_axi_cdc_bridge``, depth 8) for the host slave and
  for the narrow master, and the DMA manager's own bridge (``nj_dma_cdc_bridge``: AW, W, AR
  and B depth 8, R depth 16, data ``Cfg.DmaDataWidth``); two-flop synchronizers for
  ``irq_ext_i`` and ``rtc_i``.
* Constraints (``syn/nj_cluster.sdc``): the gray pointers and the FIFO storage read paths
  between the domains are ``set_max_delay -datapath_only`` of one destination clock period;
  the synchronizer flops are kept together (no retiming); the level inputs are
  ``set_false_path`` into their first synchronizer flop.
* Reset: assert ``rst_ni`` and ``soc_rst_ni`` together for at least four cycles of the slower
  clock with both clocks running; release in any order. Each is deasserted synchronously
  inside. AXI transactions in flight across a reset are lost; the host must not reset one
  side alone while traffic is open.

Boot and wake flow
------------------

1. After reset every hart is parked (its clock gated). ``BOOT_ADDR`` holds
   ``Cfg.BootAddrReset``.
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
