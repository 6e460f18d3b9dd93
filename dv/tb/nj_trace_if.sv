// nj_trace_if: one hart's commit trace ports (types of nj_pkg), connected by tb_top to
// u_cluster.u_body.gen_hart[h].u_core_complex.trace_*.
interface nj_trace_if (
    input logic clk,
    input logic rst_n
);
  nj_pkg::nj_trace_int_t int_rec;
  nj_pkg::nj_trace_int_wb_t int_wb_rec;
  nj_pkg::nj_trace_fp_issue_t fp_issue_rec;
  nj_pkg::nj_trace_fp_wb_t fp_wb_rec;
endinterface
