/* Zicsr: CSRRW, CSRRS, CSRRC and their immediate forms on mscratch, mtvec, mie, mepc,
 * mcause, mtval and mstatus (MIE, MPIE, FS; MPP reads 11), reads of mhartid and mvendorid
 * (marchid and mimpid are implementation values), and the FP CSRs fflags, frm, fcsr.
 * Counter CSRs are read but their values are not used (the design's values are taken by the
 * trace scoreboard, and the Spike comparison skips them). */
  .text
  .globl main
main:
  li      s1, 0
  li      t0, 0x12345678
  csrw    mscratch, t0
  csrrs   t1, mscratch, zero
  add     s1, s1, t1
  li      t2, 0xff00
  csrrs   t1, mscratch, t2
  add     s1, s1, t1
  csrrc   t1, mscratch, t0
  add     s1, s1, t1
  csrrwi  t1, mscratch, 0x15
  add     s1, s1, t1
  csrrsi  t1, mscratch, 0x0a
  add     s1, s1, t1
  csrrci  t1, mscratch, 0x01
  add     s1, s1, t1
  csrr    t1, mscratch
  add     s1, s1, t1
  /* mtvec: keep the handler, check the written base */
  csrr    s2, mtvec
  la      t0, main
  csrw    mtvec, t0
  csrr    t1, mtvec
  sub     t1, t1, t0
  add     s1, s1, t1
  csrw    mtvec, s2
  /* mepc, mcause, mtval */
  li      t0, 0x10000103
  csrw    mepc, t0
  csrr    t1, mepc
  add     s1, s1, t1
  li      t0, 0x8000000b
  csrw    mcause, t0
  csrr    t1, mcause
  add     s1, s1, t1
  li      t0, 0xdeadbeef
  csrw    mtval, t0
  csrr    t1, mtval
  add     s1, s1, t1
  /* mie: machine software, timer and external bits */
  li      t0, 0x888
  csrw    mie, t0
  csrr    t1, mie
  add     s1, s1, t1
  csrw    mie, zero
  /* mstatus: MPIE, FS; MIE stays 0 so no interrupt is taken */
  li      t0, 0x80
  csrs    mstatus, t0
  csrr    t1, mstatus
  li      t2, 0x1888
  and     t1, t1, t2
  add     s1, s1, t1
  csrc    mstatus, t0
  /* identification */
  csrr    t1, mhartid
  add     s1, s1, t1
  csrr    t1, mvendorid
  add     s1, s1, t1
  /* FP CSRs */
  li      t0, 0x1f
  csrw    fflags, t0
  csrr    t1, fflags
  add     s1, s1, t1
  li      t0, 3
  csrw    frm, t0
  csrr    t1, fcsr
  add     s1, s1, t1
  csrrci  t1, fflags, 0x5
  add     s1, s1, t1
  csrr    t1, fcsr
  add     s1, s1, t1
  fscsr   zero
  /* counters: read only (values depend on timing) */
  csrr    t1, mcycle
  csrr    t1, minstret
  csrr    t1, mcycleh
  li      t0, 0x7fffffff
  and     a0, s1, t0
  ret
