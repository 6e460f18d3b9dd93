// nj_skid_buffer: two-entry valid/ready register slice.
//
// Cuts both the forward path (out_valid_o and out_data_o leave a register) and the
// backward path (in_ready_o leaves a register) at full throughput: one transfer per cycle
// in steady state, one cycle of latency. When the output stalls, one more element is
// caught in the skid register; in_ready_o falls in the next cycle.
module nj_skid_buffer #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    // input side
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    // output side
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic  out_valid_q;
  logic  out_valid_d;
  data_t out_data_q;
  logic  skid_valid_q;
  logic  skid_valid_d;
  data_t skid_data_q;
  logic  in_fire;
  logic  out_fire;
  logic  out_load;
  logic  skid_load;

  assign in_ready_o = !skid_valid_q;
  assign in_fire = in_valid_i && in_ready_o;
  assign out_fire = out_valid_q && out_ready_i;

  // The output register loads when it is empty or draining, from the skid register first.
  assign out_load = (out_fire || !out_valid_q) && (skid_valid_q || in_fire);
  // The skid register catches an input that arrives while the output register stalls.
  assign skid_load = in_fire && out_valid_q && !out_ready_i;

  always_comb begin : proc_valid_next
    out_valid_d = out_valid_q;
    if (out_load) begin
      out_valid_d = 1'b1;
    end else if (out_fire) begin
      out_valid_d = 1'b0;
    end
    skid_valid_d = skid_valid_q;
    if (skid_load) begin
      skid_valid_d = 1'b1;
    end else if (out_load) begin
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;

endmodule
