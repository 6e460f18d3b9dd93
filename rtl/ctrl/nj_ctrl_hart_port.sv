// nj_ctrl_hart_port: one hart's peripheral port into the control block.
//
// Takes one nj_mem32 request at a time (ready is a register, high while the hart has nothing
// in the block) and decodes it when it is accepted: outside the control window it answers
// err; a read of BARRIER joins the barrier (participants) or returns the episode count
// (non-participants); anything else is a register access through the arbiter.
// Latency from the handshake cycle A to the response cycle: A+2 for an error or a barrier
// read that does not wait, A+3 for a register write, A+4 for a register read without
// contention, one cycle after the release for a waiting barrier read. The response is a
// register, valid for one cycle; ready returns high in the same cycle.
module nj_ctrl_hart_port (
    input logic clk_i,
    input logic rst_ni,

    // Peripheral port from the hart
    input  logic                  periph_req_valid_i,
    input  nj_pkg::nj_mem32_req_t periph_req_i,
    output logic                  periph_req_ready_o,
    output nj_pkg::nj_mem32_rsp_t periph_rsp_o,

    // Barrier
    input  logic        barrier_participant_i,  // this hart is in the effective mask
    input  logic [31:0] barrier_count_i,        // completed episodes
    output logic        barrier_arrive_o,       // pulse: this hart joins the barrier
    input  logic        barrier_release_i,      // pulse: the barrier completed for this hart
    input  logic [31:0] barrier_count_next_i,   // episode count after the release

    // Register access towards the arbiter
    output logic                          reg_req_valid_o,
    output nj_ctrl_pkg::nj_ctrl_reg_req_t reg_req_o,
    input  logic                          reg_gnt_i,
    input  logic                          reg_rsp_valid_i,
    input  nj_ctrl_pkg::nj_ctrl_reg_rsp_t reg_rsp_i
);

  typedef enum logic [2:0] {
    PortIdle,         // ready for a request
    PortErr,          // outside the control window: answer err
    PortBarrierJoin,  // barrier read: join or answer the count
    PortBarrierWait,  // joined: wait for the release
    PortRegReq,       // register access requested from the arbiter
    PortRegWait       // granted: wait for the register block's response
  } port_state_e;

  port_state_e state_q;
  port_state_e state_d;

  logic req_fire;
  logic req_in_window;
  logic req_is_barrier;

  nj_ctrl_pkg::nj_ctrl_reg_req_t req_q;

  logic ready_q;
  logic rsp_valid_q;
  logic rsp_valid_d;
  logic [31:0] rsp_rdata_q;
  logic [31:0] rsp_rdata_d;
  logic rsp_err_q;
  logic rsp_err_d;

  // Decode at acceptance, from the hart's request register. ready_q equals
  // (state_q == PortIdle) and drives only the ready output, which so leaves the block straight
  // from its flop; the port's own logic takes the state.
  always_comb begin
    req_fire = periph_req_valid_i && (state_q == PortIdle);
    req_in_window = (periph_req_i.addr[19:12] == nj_ctrl_pkg::CtrlWindowSel);
    req_is_barrier = req_in_window && !periph_req_i.we &&
        (periph_req_i.addr[11:2] == nj_ctrl_pkg::BarrierOffset[11:2]);
  end

  always_comb begin
    state_d = state_q;
    rsp_valid_d = 1'b0;
    rsp_rdata_d = '0;
    rsp_err_d = 1'b0;
    barrier_arrive_o = 1'b0;
    unique case (state_q)
      PortIdle: begin
        if (req_fire) begin
          if (!req_in_window) begin
            state_d = PortErr;
          end else if (req_is_barrier) begin
            state_d = PortBarrierJoin;
          end else begin
            state_d = PortRegReq;
          end
        end
      end
      PortErr: begin
        rsp_valid_d = 1'b1;
        rsp_err_d = 1'b1;
        state_d = PortIdle;
      end
      PortBarrierJoin: begin
        if (barrier_participant_i) begin
          barrier_arrive_o = 1'b1;
          state_d = PortBarrierWait;
        end else begin
          rsp_valid_d = 1'b1;
          rsp_rdata_d = barrier_count_i;
          state_d = PortIdle;
        end
      end
      PortBarrierWait: begin
        if (barrier_release_i) begin
          rsp_valid_d = 1'b1;
          rsp_rdata_d = barrier_count_next_i;
          state_d = PortIdle;
        end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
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

  always_ff @(posedge clk_i) begin
    if (rsp_valid_d) begin
      rsp_rdata_q <= rsp_rdata_d;
      rsp_err_q   <= rsp_err_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      req_q.addr  <= {periph_req_i.addr[nj_ctrl_pkg::RegAddrWidth-1:2], 2'b00};
      req_q.we    <= periph_req_i.we;
      req_q.wdata <= periph_req_i.wdata;
      req_q.be    <= periph_req_i.be;
    end
  end

  always_comb begin
    periph_req_ready_o = ready_q;
    periph_rsp_o.valid = rsp_valid_q;
    periph_rsp_o.rdata = rsp_rdata_q;
    periph_rsp_o.err = rsp_err_q;
    reg_req_valid_o = (state_q == PortRegReq);
    reg_req_o = req_q;
  end

  // Address bits above the window and below the word are not decoded.
  logic unused_addr_bits;
  assign unused_addr_bits = ^{periph_req_i.addr[31:20], periph_req_i.addr[1:0]};

endmodule
