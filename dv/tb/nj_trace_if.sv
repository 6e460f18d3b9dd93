// nj_trace_if: one hart's commit trace ports (types of nj_pkg), connected by tb_top to
// u_cluster.u_body.gen_hart[h].u_core_complex.trace_*, and the core's mcause register
// (u_core.u_csr.mcause_q): in the cycle a trap record is valid it holds the trap's cause,
// which tells the scoreboard an interrupt from an exception and which interrupt was taken.
interface nj_trace_if (
    input logic clk,
    input logic rst_n
);
  nj_pkg::nj_trace_int_t int_rec;
  nj_pkg::nj_trace_int_wb_t int_wb_rec;
  nj_pkg::nj_trace_fp_issue_t fp_issue_rec;
  nj_pkg::nj_trace_fp_wb_t fp_wb_rec;
  logic [31:0] mcause;
endinterface
