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

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_skid_buffer_checker: rst_ni high at two clock edges and never asserted");

  int unsigned level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_level
    if (!rst_ni) begin
      level_q <= 0;
    end else begin
      level_q <= level_q + 32'(in_valid_i && in_ready_o) - 32'(out_valid_o && out_ready_i);
    end
  end

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("nj_skid_buffer: output changed before it was taken");

  a_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) level_q <= 2)
  else $error("nj_skid_buffer: more than two elements held");

  a_valid_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      out_valid_o == (level_q != 0))
  else $error("nj_skid_buffer: output valid disagrees with the elements held");

endmodule
