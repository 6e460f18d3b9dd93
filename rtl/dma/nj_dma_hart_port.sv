// nj_dma_hart_port: one hart's peripheral port into the DMA front end.
//
// Takes one nj_mem32 request at a time (ready is a register, high while the hart has
// nothing in the front end). A request outside the DMA window answers err; anything else
// becomes one register access (nj_ctrl_reg_req_t) towards the front end's router, which
// sends a LAUNCH read to the launch unit and everything else to the register arbiter. A
// LAUNCH read may wait many cycles (queue full); other harts' ports are not blocked.
// Latency from the handshake cycle A: A+2 for an error, A+3 for a register write, A+4 for a
// register read without contention; a launch answers one cycle after the launch unit.
// The response is a register, valid for one cycle; ready returns high in the same cycle.
module nj_dma_hart_port (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // peripheral port from the hart
    input  logic                          periph_req_valid_i,
    input  nj_pkg::nj_mem32_req_t         periph_req_i,
    output logic                          periph_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t         periph_rsp_o,
    // register access towards the router
    output logic                          reg_req_valid_o,
    output nj_ctrl_pkg::nj_ctrl_reg_req_t reg_req_o,
    input  logic                          reg_gnt_i,
    input  logic                          reg_rsp_valid_i,
    input  nj_ctrl_pkg::nj_ctrl_reg_rsp_t reg_rsp_i
);

  typedef enum logic [1:0] {
    PortIdle,     // ready for a request
    PortErr,      // outside the DMA window: answer err
    PortRegReq,   // access requested
    PortRegWait   // granted: wait for the response
  } port_state_e;

  port_state_e state_q;
  port_state_e state_d;
  logic ready_q;
  logic req_fire;
  logic req_in_window;
  nj_ctrl_pkg::nj_ctrl_reg_req_t req_q;
  logic rsp_valid_q;
  logic rsp_valid_d;
  logic [31:0] rsp_rdata_q;
  logic [31:0] rsp_rdata_d;
  logic rsp_err_q;
  logic rsp_err_d;

  // ready_q drives the port alone; the port's own logic takes the same value from the state
  // (ready_q is loaded with state_d == PortIdle), so the output flop has no internal load.
  assign req_fire = periph_req_valid_i && (state_q == PortIdle);
  assign req_in_window = (periph_req_i.addr[19:12] == nj_dma_pkg::DmaWindowSel);

  always_comb begin : proc_state_next
    state_d = state_q;
    rsp_valid_d = 1'b0;
    rsp_rdata_d = '0;
    rsp_err_d = 1'b0;
    unique case (state_q)
      PortIdle: begin
        if (req_fire) begin
          state_d = req_in_window ? PortRegReq : PortErr;
        end
      end
      PortErr: begin
        rsp_valid_d = 1'b1;
        rsp_err_d = 1'b1;
        state_d = PortIdle;
      end
      PortRegReq: begin
        if (reg_gnt_i) begin
          state_d = PortRegWait;
        end
      end
      PortRegWait: begin
        if (reg_rsp_valid_i) begin
          rsp_valid_d = 1'b1;
          rsp_rdata_d = reg_rsp_i.rdata;
          rsp_err_d = reg_rsp_i.err;
          state_d = PortIdle;
        end
      end
      default: begin
        state_d = PortIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      state_q <= PortIdle;
      ready_q <= 1'b1;
      rsp_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      ready_q <= (state_d == PortIdle);
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_regs
    if (rsp_valid_d) begin
      rsp_rdata_q <= rsp_rdata_d;
      rsp_err_q   <= rsp_err_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_reg
    if (req_fire) begin
      req_q.addr  <= {periph_req_i.addr[nj_ctrl_pkg::RegAddrWidth-1:2], 2'b00};
      req_q.we    <= periph_req_i.we;
      req_q.wdata <= periph_req_i.wdata;
      req_q.be    <= periph_req_i.be;
    end
  end

  assign periph_req_ready_o = ready_q;
  assign periph_rsp_o.valid = rsp_valid_q;
  assign periph_rsp_o.rdata = rsp_rdata_q;
  assign periph_rsp_o.err = rsp_err_q;
  assign reg_req_valid_o = (state_q == PortRegReq);
  assign reg_req_o = req_q;

  // Address bits above the window and below the word are not decoded.
  logic unused_addr_bits;
  assign unused_addr_bits = ^{periph_req_i.addr[31:20], periph_req_i.addr[1:0]};

endmodule
