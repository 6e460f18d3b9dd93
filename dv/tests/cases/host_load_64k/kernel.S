/* host_load_64k: no hart runs; the test measures the host's image loads (host.c). The
 * image only holds this word. */
  .text
  .globl main
main:
  li a0, 0
  ret
