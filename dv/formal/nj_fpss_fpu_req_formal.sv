// nj_fpss_fpu_req_formal: proof harness of the FPU request register nj_fpss_fpu_req (S1)
// for SymbiYosys.
//
// Free inputs: S0's load (also while S1 is not free, which S1 ignores), request, forward
// flags and modes, the FPU's in_ready, out_valid and result. Assumed (issue stage rule 1
// and the FPU chapter): S0 sets a forward flag only while the forwarding record names an
// operation (acc_valid_o); a pipelined operation accepted in cycle a is on the FPU output in
// a + 4; the FPU returns a result only for an accepted operation and accepts while fewer
// than MaxFpuOps are outstanding (its credits allow fewer). Reset is asserted in the first
// cycle and may be asserted again at any time. Proved: S1 is valid from a load while free_o
// until the FPU takes it (free_o exactly when empty or taken) and presents the loaded request
// and modes, with each operand forwarded in a cycle it was not taken replaced by the
// forwarded value (the FPU result as the register file holds it, unboxed for an FP32
// consumer); a forward flag is at the FPU input exactly in the cycle after a load with it,
// while the producer (a pipelined FP-destination operation accepted four cycles earlier) is
// on the FPU output, and is cleared after it; the forwarding record names exactly the
// pipelined FP-destination operations accepted three cycles earlier (rd and box); the
// in-flight count is S1 plus accepted, not returned operations, and clk_en_o is "count
// not zero". Without FORMAL the same properties are concurrent assertions.
module nj_fpss_fpu_req_formal #(
    parameter int unsigned MaxFpuOps = 14
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   load_i,
    input nj_fp_pkg::nj_fpu_req_t req_i,
    input logic [            2:0] fwd_i,
    input logic [            2:0] [1:0] fwd_mode_i,
    input logic                   fpu_in_ready_i,
    input logic                   fpu_out_valid_i,
    input logic [           63:0] fpu_out_result_i
);

  import nj_fp_pkg::*;
  import nj_fpss_pkg::*;

  typedef struct packed {
    logic       valid;
    logic [4:0] rd;
    logic       box;
  } acc_rec_t;

  logic                 free;
  logic                 in_valid;
  nj_fpu_req_t          in_req;
  logic [2:0]           in_fwd;
  logic [2:0][1:0]      in_fwd_mode;
  logic                 acc_valid;
  logic [4:0]           acc_rd;
  logic                 acc_box;
  logic                 valid;
  logic                 accept;
  logic [3:0]           inflight;
  logic                 clk_en;

  nj_fpss_fpu_req u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (load_i),
      .req_i            (req_i),
      .fwd_i            (fwd_i),
      .fwd_mode_i       (fwd_mode_i),
      .free_o           (free),
      .fpu_in_valid_o   (in_valid),
      .fpu_in_ready_i   (fpu_in_ready_i),
      .fpu_in_req_o     (in_req),
      .fpu_in_fwd_o     (in_fwd),
      .fpu_in_fwd_mode_o(in_fwd_mode),
      .fpu_out_valid_i  (fpu_out_valid_i),
      .fpu_out_result_i (fpu_out_result_i),
      .acc_valid_o      (acc_valid),
      .acc_rd_o         (acc_rd),
      .acc_box_o        (acc_box),
      .valid_o          (valid),
      .accept_o         (accept),
      .inflight_o       (inflight),
      .clk_en_o         (clk_en)
  );

  // The forwarded operand (FP subsystem chapter, late forwarding; FPU chapter): the FPU
  // result as the register file would hold it (NaN-boxed with mode bit 0), unboxed for an
  // FP32 consumer with mode bit 1 (an improperly boxed value reads as the canonical NaN).
  function automatic logic [63:0] forwarded(logic [63:0] result, logic [1:0] mode);
    logic [63:0] reg_value;
    reg_value = mode[0] ? {32'hffff_ffff, result[31:0]} : result;
    if (!mode[1]) return reg_value;
    if (reg_value[63:32] == 32'hffff_ffff) return {32'h0, reg_value[31:0]};
    return {32'h0, CanonNanS};
  endfunction

  // Expected S1: the loaded request, its operands replaced by forwarded values once not
  // taken in the forwarding cycle.
  logic                  load_fire;
  logic                  take;
  logic                  exp_valid_q;
  nj_fpu_req_t           exp_req_q;
  logic        [2:0]     exp_fwd_q;
  logic        [2:0][1:0] exp_mode_q;
  nj_fpu_req_t           eff_req;  // the request the FPU takes this cycle
  logic                  loaded_q;  // S1 was loaded in the previous cycle

  assign load_fire = load_i && (!exp_valid_q || take);
  assign take = in_valid && fpu_in_ready_i;

  always_comb begin : proc_eff_req
    eff_req = exp_req_q;
    for (int unsigned j = 0; j < 3; j++) begin
      if (exp_fwd_q[j]) eff_req.operands[j] = forwarded(fpu_out_result_i, exp_mode_q[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_exp_ctrl
    if (!rst_ni) begin
      exp_valid_q <= 1'b0;
      exp_fwd_q   <= '0;
      loaded_q    <= 1'b0;
    end else begin
      loaded_q <= load_fire;
      if (load_fire) begin
        exp_valid_q <= 1'b1;
        exp_fwd_q   <= fwd_i;
      end else begin
        if (take) exp_valid_q <= 1'b0;
        exp_fwd_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_exp_data
    if (load_fire) begin
      exp_req_q  <= req_i;
      exp_mode_q <= fwd_mode_i;
    end else if (exp_valid_q && !take) begin
      exp_req_q <= eff_req;
    end
  end

  // Accepted operations: outstanding count and the history of accepted pipelined ones
  // (index k: accepted k + 1 cycles ago).
  localparam int unsigned OpsWidth = 4;

  logic                      pipe_now;
  acc_rec_t                  fp_now;
  logic     [           3:0] pipe_hist_q;
  acc_rec_t [           3:0] fp_hist_q;
  logic     [OpsWidth-1:0]   ops_q;  // accepted by the FPU, not returned

  assign pipe_now = take && (in_req.op != FpOpDiv) && (in_req.op != FpOpSqrt);
  assign fp_now.valid = pipe_now && (in_req.tag[6:5] == DestFp);
  assign fp_now.rd = in_req.tag[4:0];
  assign fp_now.box = in_req.tag[7];

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ops
    if (!rst_ni) begin
      pipe_hist_q <= '0;
      fp_hist_q   <= '0;
      ops_q       <= '0;
    end else begin
      pipe_hist_q <= {pipe_hist_q[2:0], pipe_now};
      fp_hist_q   <= {fp_hist_q[2:0], fp_now};
      ops_q       <= ops_q + OpsWidth'(take) - OpsWidth'(fpu_out_valid_i);
    end
  end

  // Rules of S0 and the FPU.
  logic env_ok;
  assign env_ok = (!(load_fire && (fwd_i != '0)) || acc_valid) &&
                  (!pipe_hist_q[3] || fpu_out_valid_i) && (!fpu_out_valid_i || (ops_q != '0)) &&
                  (!fpu_in_ready_i || (32'(ops_q) < MaxFpuOps));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (rst_ni) assume (env_ok);
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      // S1 holds its request until the FPU takes it.
      assert (in_valid == exp_valid_q);
      assert (valid == in_valid);
      assert (free == (!exp_valid_q || take));
      assert (accept == take);
      if (in_valid) begin
        assert (in_req == exp_req_q);
        assert (in_fwd == exp_fwd_q);
        assert (in_fwd_mode == exp_mode_q);
      end
      // Late forwarding: flags only in S1's first cycle, while the producer is on the
      // FPU output.
      if (in_fwd != '0) assert (loaded_q && fp_hist_q[3].valid && fpu_out_valid_i);
      // The forwarding record.
      assert (acc_valid == fp_hist_q[2].valid);
      if (acc_valid) assert ((acc_rd == fp_hist_q[2].rd) && (acc_box == fp_hist_q[2].box));
      // Operations in flight and the clock enable.
      assert (32'(inflight) == 32'(exp_valid_q) + 32'(ops_q));
      assert (clk_en == (inflight != '0));
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (in_fwd[2] && take);
      cover (in_fwd[0] && in_fwd[1] && !take && in_fwd_mode[0] == 2'b11);
      cover (exp_valid_q && !loaded_q && !take && fp_hist_q[3].valid);
      cover (take && load_fire && in_fwd[1]);
      cover (inflight == 4'd6 && fpu_out_valid_i);
    end
  end
`else
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  a_s1_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid == exp_valid_q && valid == in_valid && free == (!exp_valid_q || take) &&
      accept == take);

  a_s1_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid |-> in_req == exp_req_q && in_fwd == exp_fwd_q && in_fwd_mode == exp_mode_q);

  a_fwd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fwd != '0 |-> loaded_q && fp_hist_q[3].valid && fpu_out_valid_i);

  a_acc_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_valid == fp_hist_q[2].valid &&
      (!acc_valid || (acc_rd == fp_hist_q[2].rd && acc_box == fp_hist_q[2].box)));

  a_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(inflight) == 32'(exp_valid_q) + 32'(ops_q) && clk_en == (inflight != '0));
`endif

endmodule
