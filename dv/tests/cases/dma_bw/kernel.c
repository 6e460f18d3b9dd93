/* dma_bw: the host alone drives the DMA; the harts are not woken. */
int main(unsigned h) {
  (void)h;
  return 0;
}
