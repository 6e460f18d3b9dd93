// nj_mem_sb: final-memory scoreboard. After the host program has returned, reads every run
// of TCDM words holding bytes the model has defined (loaded or written) through the host
// slave with INCR bursts of up to 256 beats within 4 KiB, and compares every word with the
// model. An error response inside a defined run is an error (words outside the runs were
// never written and may hold uncorrectable random contents). Every mismatching word is
// counted (mismatches) and the first ones are printed with address, design and model value;
// the closing line gives the count and the address range of all mismatches.
class nj_mem_sb;
  nj_axi_host_agent host;
  int unsigned errors = 0;
  int unsigned words = 0;
  int unsigned mismatches = 0;
  bit [31:0] first_bad = 0;
  bit [31:0] last_bad = 0;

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
    if (mismatches) begin
      $display("MEM SB: %0d words differ from the model, first 0x%08h, last 0x%08h", mismatches,
               first_bad, last_bad);
    end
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
        if (nj_tb_pkg::nj_sb_mem_check(int'(a + 8 * i), longint'(data[i])) != 0) begin
          if (mismatches == 0) first_bad = a + 8 * i;
          last_bad = a + 8 * i;
          mismatches++;
        end
        words++;
      end
      a += beats * 8;
    end
  endtask
endclass
