// nj_dmi_if: the cluster's Debug Module Interface (dmi_* ports of nj_cluster) as the SoC's
// debug transport sees it, in the SoC clock domain. Requests: valid/ready with address,
// operation (0 none, 1 read, 2 write) and write data; responses: valid/ready with read data
// and the response code.
interface nj_dmi_if (
    input logic clk,
    input logic rst_n
);
  logic req_valid;
  logic req_ready;
  logic [6:0] req_addr;
  logic [1:0] req_op;
  logic [31:0] req_data;
  logic rsp_valid;
  logic rsp_ready;
  logic [31:0] rsp_data;
  logic [1:0] rsp_resp;
endinterface
