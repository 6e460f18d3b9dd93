// nj_skid_buffer_checker: concurrent assertions for nj_skid_buffer, attached by bind.
//
// The output keeps valid and data until it is taken; no element is created or lost
// (input transfers minus output transfers stays within the two entries).
module nj_skid_buffer_checker #(
    parameter type data_t = logic
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  in_valid_i,
    input logic  in_ready_o,
    input logic  out_valid_o,
    input logic  out_ready_i,
    input data_t out_data_o
);

  int unsigned level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_level
    if (!rst_ni) begin
      level_q <= 0;
    end else begin
      level_q <= level_q + 32'(in_valid_i && in_ready_o) - 32'(out_valid_o && out_ready_i);
    end
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("nj_skid_buffer: output changed before it was taken");

  a_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= 2)
  else $error("nj_skid_buffer: more than two elements held");

  a_valid_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (level_q != 0))
  else $error("nj_skid_buffer: output valid disagrees with the elements held");

endmodule
