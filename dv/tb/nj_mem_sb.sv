// nj_mem_sb: final-memory scoreboard. After the host program has returned, reads every run
// of TCDM words holding bytes the model has defined (loaded or written) through the host
// slave with INCR bursts of up to 256 beats within 4 KiB, and compares every word with the
// model. An error response inside a defined run is an error (words outside the runs were
// never written and may hold uncorrectable random contents).
class nj_mem_sb;
  nj_axi_host_agent host;
  int unsigned errors = 0;
  int unsigned words = 0;

  function new(nj_axi_host_agent host);
    this.host = host;
  endfunction

  task automatic run();
    int lo;
    int hi;
    int from = 0;
    int unsigned runs = 0;
    while (nj_tb_pkg::nj_sb_mem_range(
        from, lo, hi
    ) != 0) begin
      runs++;
      read_run(lo, hi);
      from = hi;
    end
    $display("MEM SB: compared %0d words in %0d runs", words, runs);
  endtask

  task automatic read_run(int lo, int hi);
    bit [31:0] a;
    bit [63:0] data[$];
    bit [1:0] resp;
    int unsigned beats;
    a = lo;
    while (a < 32'(hi)) begin
      beats = (32'h1000 - (a & 32'hfff)) / 8;
      if (beats > 256) beats = 256;
      if (a + beats * 8 > 32'(hi)) beats = (32'(hi) - a) / 8;
      data.delete();
      host.burst_read(a, beats, data, resp);
      if (resp != 2'b00) begin
        errors++;
        $display("MEM SB ERROR: burst read 0x%08h response %0d", a, resp);
      end
      foreach (data[i]) begin
        errors += nj_tb_pkg::nj_sb_mem_check(int'(a + 8 * i), longint'(data[i]));
        words++;
      end
      a += beats * 8;
    end
  endtask
endclass
