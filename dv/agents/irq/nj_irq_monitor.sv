// nj_irq_monitor: watches irq_eoc_o, irq_dma_o and irq_err_o every cluster cycle, counts
// rising edges (cover points irq.*), serves the host agent's interrupt waits through
// lines(), and flags an error interrupt unless the test allows it (+expect_err_irq).
class nj_irq_monitor;
  virtual nj_irq_if vif;
  int unsigned rises[3];
  int unsigned falls[3];
  bit allow_err = 0;
  int unsigned errors = 0;
  bit [2:0] level = '0;

  function new(virtual nj_irq_if vif);
    this.vif = vif;
    allow_err = $test$plusargs("expect_err_irq");
  endfunction

  // Current levels: bit 0 EOC, 1 DMA, 2 error.
  function bit [2:0] lines();
    return level;
  endfunction

  task automatic run();
    bit [2:0] now;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        level = '0;
        continue;
      end
      now = {vif.err === 1'b1, vif.dma === 1'b1, vif.eoc === 1'b1};
      for (int i = 0; i < 3; i++) begin
        if (now[i] && !level[i]) rises[i]++;
        if (!now[i] && level[i]) falls[i]++;
      end
      if (now[2] && !level[2] && !allow_err) begin
        errors++;
        $display("IRQ MONITOR ERROR: unexpected error interrupt at %0t", $time);
      end
      level = now;
    end
  endtask

  function void dump(int fd);
    string names[3] = '{"eoc", "dma", "err"};
    for (int i = 0; i < 3; i++) begin
      $fdisplay(fd, "irq.%s.raised %0d", names[i], rises[i]);
      $fdisplay(fd, "irq.%s.cleared %0d", names[i], falls[i]);
    end
  endfunction
endclass
