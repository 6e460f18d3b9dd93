Nightjar-CC documentation
=========================

Nightjar-CC is an eight-core RISC-V floating-point compute cluster: in-order RV32IMA cores
offload FP work to a decoupled FP subsystem per core, stream units turn affine memory walks
into FP operands, and a banked, SECDED-protected TCDM sits behind a crossbar.

This is the documentation of release 1.0; :doc:`release_notes` lists what it contains, the
figures it was signed off with and its known issues.

.. toctree::
   :maxdepth: 2

   release_notes
   architecture
   integration
   interfaces
   registers
   driver
   isa_custom
   core
   fetch
   fpss
   fpu
   stream
   tcdm
   debug
   axi
   power
   dma
   verification
   test_plan
   known_issues
