Nightjar-CC documentation
=========================

Nightjar-CC is an eight-core RISC-V floating-point compute cluster: in-order RV32IMA cores
offload FP work to a decoupled FP subsystem per core, stream units turn affine memory walks
into FP operands, and a banked, SECDED-protected TCDM sits behind a crossbar.

.. toctree::
   :maxdepth: 2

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
   verification
   test_plan
   known_issues
