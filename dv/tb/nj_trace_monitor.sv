// nj_trace_monitor: forwards one hart's trace records to the C++ trace scoreboard
// (nj_model_dpi.cc), which steps the model in lock step and compares.
//
// Records are registered outputs, valid for one cluster cycle each; they are sampled at the
// falling edge. Within a cycle the integer write-back is forwarded before the integer
// commit (a consumer may commit in the cycle its operand is written back), then the FP
// issue and FP write-back records.
class nj_trace_monitor;
  virtual nj_trace_if vif;
  int unsigned hart;
  int unsigned errors = 0;
  longint unsigned records = 0;

  function new(virtual nj_trace_if vif, int unsigned hart);
    this.vif = vif;
    this.hart = hart;
  endfunction

  task automatic run();
    int unsigned errors_at_cycle;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) continue;
      errors_at_cycle = errors;
      if (vif.int_wb_rec.valid === 1'b1) begin
        errors += nj_tb_pkg::nj_sb_int_wb(
            int'(hart), int'(vif.int_wb_rec.rd), int'(vif.int_wb_rec.data)
        );
        records++;
      end
      if (vif.int_rec.valid === 1'b1) begin
        errors += nj_tb_pkg::nj_sb_int(
            int'(hart),
            int'(vif.int_rec.pc),
            int'(vif.int_rec.instr),
            int'(vif.int_rec.trap),
            int'(vif.mcause),
            int'(vif.int_rec.rd_we),
            int'(vif.int_rec.rd_late),
            int'(vif.int_rec.rd),
            int'(vif.int_rec.rd_data)
        );
        records++;
      end
      if (vif.fp_issue_rec.valid === 1'b1) begin
        errors += nj_tb_pkg::nj_sb_fp_issue(int'(hart), int'(vif.fp_issue_rec.instr));
        records++;
      end
      if (vif.fp_wb_rec.valid === 1'b1) begin
        errors += nj_tb_pkg::nj_sb_fp_wb(
            int'(hart), int'(vif.fp_wb_rec.rd), longint'(vif.fp_wb_rec.data)
        );
        records++;
      end
      if (errors != errors_at_cycle && errors <= 20) begin
        $display("TRACE: hart %0d: mismatch in the records of the cycle at %0t", hart, $time);
      end
    end
  endtask
endclass
