// nj_core_tb_perf: latency figures of the core bench, from the commit trace.
//
// Samples trace_i on the core clock with the bench's ungated cycle count cyc_i; a record
// seen at an edge committed at the previous edge (commit = cyc_i - 1). Labels come from
// the program's symbol file (+sym=): the first loop iteration warms nothing (the fetch
// model has no cache) and every occurrence is measured; the last one is printed.
//   perf_lu_ld, perf_lu_use       load-use latency: commit(use) - commit(load)
//   perf_br, perf_br_top          taken backward branch: commit(top) - commit(branch) - 1
//   perf_mp, perf_mp_tgt          mispredicted forward branch: likewise
//   perf_jal, perf_jal_tgt        jal: likewise
//   perf_cpi_start, perf_cpi_end  cycles per instruction between the two commits
// PERF lines are printed by report().
module nj_core_tb_perf (
    input logic                  clk_i,
    input logic                  rst_ni,
    input longint unsigned       cyc_i,
    input nj_pkg::nj_trace_int_t trace_i
);
  logic [31:0] sym[string];
  longint last_commit[logic [31:0]];
  longint fig[string];
  longint cpi_start;
  longint cpi_count;
  bit cpi_on;

  initial begin
    string path;
    int fd;
    if ($value$plusargs("sym=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd != 0) begin
        while (!$feof(
            fd
        )) begin
          string name;
          logic [31:0] addr;
          if ($fscanf(fd, "%s %h\n", name, addr) == 2) sym[name] = addr;
        end
        $fclose(fd);
      end
    end
  end

  function automatic bit at(string name, logic [31:0] pc);
    return sym.exists(name) && sym[name] == pc;
  endfunction

  function automatic void pair(string fname, string first, string second, logic [31:0] pc,
                               longint now, longint sub);
    if (at(second, pc) && sym.exists(first) && last_commit.exists(sym[first]))
      fig[fname] = now - last_commit[sym[first]] - sub;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpi_on = 1'b0;
      cpi_count = 0;
    end else if (trace_i.valid && !trace_i.trap) begin
      longint now;
      now = longint'(cyc_i) - 1;
      pair("load_use_latency", "perf_lu_ld", "perf_lu_use", trace_i.pc, now, 0);
      pair("taken_branch_penalty", "perf_br", "perf_br_top", trace_i.pc, now, 1);
      pair("mispredict_penalty", "perf_mp", "perf_mp_tgt", trace_i.pc, now, 1);
      pair("jal_penalty", "perf_jal", "perf_jal_tgt", trace_i.pc, now, 1);
      if (cpi_on) cpi_count++;
      if (at("perf_cpi_start", trace_i.pc)) begin
        cpi_on = 1'b1;
        cpi_start = now;
        cpi_count = 0;
      end
      if (at("perf_cpi_end", trace_i.pc) && cpi_on) begin
        cpi_on = 1'b0;
        fig["cpi_x1000"] = ((now - cpi_start) * 1000) / cpi_count;
      end
      last_commit[trace_i.pc] = now;
    end
  end

  // Prints every figure measured; returns the number of figures.
  function automatic int report();
    foreach (fig[k]) begin
      if (k == "cpi_x1000")
        $display("PERF cpi_int_kernel = %0d.%03d cycles", fig[k] / 1000, fig[k] % 1000);
      else $display("PERF %s = %0d cycles", k, fig[k]);
    end
    return fig.size();
  endfunction

  function automatic longint get(string k);
    return fig.exists(k) ? fig[k] : -1;
  endfunction

endmodule
