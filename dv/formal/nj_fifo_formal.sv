// nj_fifo_formal: proof harness of nj_fifo for SymbiYosys.
//
// All inputs are free, a pop in a flush cycle included. Reset is asserted in the first
// cycle and may be asserted again at any time. The properties are those of
// nj_fifo_formal_props (dv/assert/common): count within [0, Depth] and equal to the level
// of the handshakes, no overflow or underflow, fall-through presentation, and order and
// data by a tracked element (picked by the free input track_i). The unit bench tb_common
// also runs this harness in simulation, where the properties are concurrent assertions.
module nj_fifo_formal #(
    parameter int unsigned Depth = 3,
    parameter bit FallThrough = 1'b0,
    parameter int unsigned DataWidth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 push_valid_i,
    input logic [DataWidth-1:0] push_data_i,
    input logic                 pop_ready_i,
    input logic                 track_i
);

  typedef logic [DataWidth-1:0] data_t;

  logic                  push_ready;
  logic                  pop_valid;
  data_t                 pop_data;
  logic [CountWidth-1:0] count;

  nj_fifo #(
      .data_t     (data_t),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  nj_fifo_formal_props #(
      .data_t     (data_t),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_formal_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count),
      .track_i     (track_i)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
