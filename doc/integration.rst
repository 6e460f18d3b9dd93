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
                                                4-bit ID, INCR/FIXED/WRAP, narrow transfers
``m_axi_*``                --     soc_clk_i     AXI4 manager, 64-bit, 8-bit ID: instruction
                                                refills outside the window and the cores'
                                                external loads and stores
``d_axi_*``                --     soc_clk_i     AXI4 DMA manager, ``Cfg.DmaDataWidth`` data,
                                                4-bit ID; idle in this release (valids low,
                                                readies high)
``irq_ext_i[N-1:0]``       in     async level   external interrupt per hart (``mip.MEIP``)
``rtc_i``                  in     async         real-time clock; ``mtime`` counts its rising
                                                edges (at most ``clk_i``/4)
``irq_eoc_o``              out    clk_i         end of computation (all woken harts done)
``irq_dma_o``              out    clk_i         DMA completion (never set in this release)
``irq_err_o``              out    clk_i         error summary (uncorrectable ECC)
``qreqn_i``                 in     async         AMBA Q-channel QREQn (synchronized inside);
                                                high at reset release
``qacceptn_o``, ``qdeny_o``  out    clk_i         QACCEPTn (reset 1), QDENY (reset 0), registers
``qactive_o``              out    soc_clk_i     QACTIVE (register; works with ``clk_i``
                                                stopped)
``dmi_*``                  --     soc_clk_i     debug module interface; idle in this release
``mbist_*``                --     clk_i         MBIST access to the banks; idle in this release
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
external interrupts, DMI requests and a busy cluster; the controller should leave STOPPED
when it sees QACTIVE. A host access while stopped waits in the cluster's CDC FIFOs and
completes after the exit; keep ``soc_clk_i`` running. An idle cluster accepts within 6
cluster cycles of QREQn being sampled low.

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
  for the narrow master; two-flop synchronizers for ``irq_ext_i`` and ``rtc_i``.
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
