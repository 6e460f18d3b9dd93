// nj_core_tb_trace_sb: commit-trace scoreboard of the core bench.
//
// Collects trace_int_i records (in order) and completes records with a late destination
// from trace_int_wb_i (the oldest open record writing that register), then compares each
// completed record in program order with the expected commit list written by gen.py from
// Spike's commit log: PC, trap, instruction word (non-trapping), destination register and
// value (a destination of x0 is no write; a value flagged "don't care" is not compared,
// such as counter CSR reads). Both trace ports are sampled on the core's clock, because
// the records hold their value while that clock is gated. A write-back that matches no
// open record, or a mismatch, is an error; at the end every expected entry must have
// been seen (done_o). Records after the last expected entry are not compared. A reset
// restarts the comparison from the first entry.
module nj_core_tb_trace_sb (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  nj_pkg::nj_trace_int_t    trace_i,
    input  nj_pkg::nj_trace_int_wb_t trace_wb_i,
    output logic                     done_o,
    output int unsigned              matched_o,
    output int unsigned              errors_o
);
  import nj_pkg::*;

  typedef struct {
    bit          trap;
    logic [31:0] pc;
    logic [31:0] instr;
    logic [4:0]  rd;
    logic [31:0] data;
    bit          care;
  } rec_t;

  typedef struct {
    rec_t r;
    bit   open_wb;
  } pend_t;

  rec_t  all_q [$];
  rec_t  exp_q [$];
  pend_t pend_q[$];
  bit    active;
  int    n_exp;

  function automatic string fmt(rec_t r);
    return $sformatf(
        "%s pc %08h instr %08h rd x%0d data %08h",
        r.trap ? "TRAP" : "commit",
        r.pc,
        r.instr,
        r.rd,
        r.data
    );
  endfunction

  initial begin
    string path;
    int fd;
    active = 1'b0;
    if ($value$plusargs("exp=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("TEST FAILED: cannot open expected commit list %s", path);
        $fatal(1);
      end
      while (!$feof(
          fd
      )) begin
        int k, rd, care;
        logic [31:0] pc, ins, val;
        if ($fscanf(fd, "%d %h %h %d %h %d\n", k, pc, ins, rd, val, care) == 6) begin
          rec_t r;
          r.trap = (k == 1);
          r.pc = pc;
          r.instr = ins;
          r.rd = rd[4:0];
          r.data = val;
          r.care = (care != 0);
          all_q.push_back(r);
        end
      end
      $fclose(fd);
      n_exp = all_q.size();
      exp_q = all_q;
      active = 1'b1;
      $display("trace scoreboard: %0d expected commits from %s", n_exp, path);
    end
  end

  assign done_o = active && (exp_q.size() == 0);

  task automatic compare_head();
    while (pend_q.size() > 0 && !pend_q[0].open_wb) begin
      rec_t got;
      rec_t exp;
      got = pend_q[0].r;
      void'(pend_q.pop_front());
      if (exp_q.size() == 0) continue;
      exp = exp_q.pop_front();
      if (got.pc !== exp.pc || got.trap !== exp.trap ||
          (!exp.trap && got.instr !== exp.instr) ||
          (!exp.trap && got.rd !== exp.rd) ||
          (!exp.trap && exp.care && exp.rd != 0 && got.data !== exp.data)) begin
        errors_o++;
        $display("%t trace mismatch at commit %0d:\n  core  %s\n  spike %s", $time, matched_o, fmt(
                 got), fmt(exp));
      end else begin
        matched_o++;
      end
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q.delete();
      exp_q = all_q;
      matched_o <= 0;
      errors_o <= 0;
    end else if (active) begin
      if (trace_wb_i.valid) begin
        int hit;
        hit = -1;
        for (int i = 0; i < pend_q.size(); i++) begin
          if (pend_q[i].open_wb && pend_q[i].r.rd == trace_wb_i.rd) begin
            hit = i;
            break;
          end
        end
        if (hit < 0) begin
          errors_o++;
          $display("%t trace: write-back x%0d = %08h matches no open record", $time, trace_wb_i.rd,
                   trace_wb_i.data);
        end else begin
          pend_q[hit].r.data = trace_wb_i.data;
          pend_q[hit].open_wb = 1'b0;
        end
      end
      if (trace_i.valid) begin
        pend_t p;
        p.r.trap = trace_i.trap;
        p.r.pc = trace_i.pc;
        p.r.instr = trace_i.instr;
        p.r.rd = (!trace_i.trap && (trace_i.rd_we || trace_i.rd_late)) ? trace_i.rd : 5'd0;
        p.r.data = trace_i.rd_data;
        p.r.care = 1'b1;
        p.open_wb = !trace_i.trap && trace_i.rd_late && (trace_i.rd != 5'd0);
        pend_q.push_back(p);
      end
      compare_head();
    end
  end

endmodule
