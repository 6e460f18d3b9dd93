// nj_core_scfg: stream configuration register of the integer core (scfgw, scfgr).
//
// Execute loads the request register (push_i) when a stream configuration access commits;
// it drives scfg_valid_o until scfg_ready_i. The read data of an accepted scfgr arrives on
// scfg_rsp_i one cycle after acceptance and waits in a holding register for the late
// write-back. One access is in flight at a time: can_push_o (registered state) is low
// while the request register, an outstanding read or the holding register is occupied.
module nj_core_scfg (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // push from execute
    input  logic                        push_i,
    input  nj_pkg::nj_scfg_req_t        push_req_i,
    input  logic                 [ 4:0] push_rd_i,
    output logic                        can_push_o,
    // stream configuration port
    output logic                        scfg_valid_o,
    output nj_pkg::nj_scfg_req_t        scfg_req_o,
    input  logic                        scfg_ready_i,
    input  nj_pkg::nj_scfg_rsp_t        scfg_rsp_i,
    // read result to the late write-back
    output logic                        wb_valid_o,
    input  logic                        wb_ready_i,
    output logic                 [ 4:0] wb_rd_o,
    output logic                 [31:0] wb_data_o,
    // state
    output logic                        busy_o
);

  logic                 req_valid_q;
  nj_pkg::nj_scfg_req_t req_q;
  logic [4:0]           rd_q;
  logic                 read_pending_q;
  logic                 hold_valid_q;
  logic [31:0]          hold_data_q;
  logic                 accept;
  logic                 rsp_capture;

  assign can_push_o = !req_valid_q && !read_pending_q && !hold_valid_q;
  assign accept = req_valid_q && scfg_ready_i;
  assign rsp_capture = read_pending_q && scfg_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      req_valid_q    <= 1'b0;
      read_pending_q <= 1'b0;
      hold_valid_q   <= 1'b0;
    end else begin
      if (push_i) begin
        req_valid_q <= 1'b1;
      end else if (accept) begin
        req_valid_q <= 1'b0;
      end
      if (accept && !req_q.write) begin
        read_pending_q <= 1'b1;
      end else if (rsp_capture) begin
        read_pending_q <= 1'b0;
      end
      if (rsp_capture) begin
        hold_valid_q <= 1'b1;
      end else if (wb_ready_i) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (push_i) begin
      req_q <= push_req_i;
      rd_q  <= push_rd_i;
    end
    if (rsp_capture) begin
      hold_data_q <= scfg_rsp_i.rdata;
    end
  end

  assign scfg_valid_o = req_valid_q;
  assign scfg_req_o = req_q;
  assign wb_valid_o = hold_valid_q;
  assign wb_rd_o = rd_q;
  assign wb_data_o = hold_data_q;
  assign busy_o = req_valid_q || read_pending_q || hold_valid_q;

endmodule
