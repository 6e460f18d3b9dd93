// nj_fpu_tb_if: the ports of nj_fpu as seen by the FPU bench. The bench drives the inputs
// at the falling clock edge and samples the outputs one time step later, so every value
// it reads is the one the rising edge that follows will use.
interface nj_fpu_tb_if (
    input logic clk_i
);
  logic                   rst_n;
  logic                   in_valid;
  logic                   in_ready;
  nj_fp_pkg::nj_fpu_req_t in_req;
  logic                   out_valid;
  logic                   out_ready;
  nj_fp_pkg::nj_fpu_rsp_t out_rsp;
  logic                   busy;
endinterface
