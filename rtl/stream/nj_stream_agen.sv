// nj_stream_agen: affine address generator of a stream unit.
//
// A job of dims_i + 1 dimensions (at most Dims) is loaded with load_i. Per dimension an
// iteration counter and a pointer ptr[d] = base + sum(k >= d) i[k] * stride[k]; the current
// element address is ptr[0] (addr_o, a register). step_i moves to the next element: the
// innermost dimension d whose counter is below its bound is incremented, the counters below
// it are cleared and ptr[0..d] are loaded with ptr[d] + stride[d] (one 32-bit adder). On the
// last element (last_o) a step ends the job. stop_i ends it at once (flush, error).
// Latency: one element per cycle; valid_o the cycle after load_i.
module nj_stream_agen #(
    parameter int unsigned Dims = 4,
    localparam int unsigned DimWidth = (Dims > 1) ? $clog2(Dims) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // job
    input  logic                      load_i,
    input  logic [31:0]               base_i,
    input  logic [DimWidth-1:0]       dims_i,
    input  logic [Dims-1:0][31:0]     bound_i,
    input  logic [Dims-1:0][31:0]     stride_i,
    // walk
    input  logic                      step_i,
    input  logic                      stop_i,
    output logic                      valid_o,
    output logic [31:0]               addr_o,
    output logic                      last_o
);

  logic                  active_q;
  logic [DimWidth-1:0]   dims_q;
  logic [Dims-1:0][31:0] bound_q;
  logic [Dims-1:0][31:0] stride_q;
  logic [Dims-1:0][31:0] cnt_q;
  logic [Dims-1:0][31:0] ptr_q;
  logic [Dims-1:0]       at_bound;
  logic [Dims-1:0]       step_dim;  // one-hot: the dimension that increments
  logic [Dims-1:0]       restart;
  logic [31:0]           step_ptr;
  logic [31:0]           step_stride;
  logic [31:0]           next_ptr;

  // A dimension beyond the job's count never increments.
  always_comb begin : proc_at_bound
    for (int unsigned d = 0; d < Dims; d++) begin
      at_bound[d] = (DimWidth'(d) > dims_q) || (cnt_q[d] == bound_q[d]);
    end
  end

  always_comb begin : proc_step_dim
    logic found;
    found = 1'b0;
    for (int unsigned d = 0; d < Dims; d++) begin
      step_dim[d] = !at_bound[d] && !found;
      found = found || !at_bound[d];
    end
  end

  always_comb begin : proc_step_ptr
    step_ptr = '0;
    step_stride = '0;
    for (int unsigned d = 0; d < Dims; d++) begin
      if (step_dim[d]) begin
        step_ptr = step_ptr | ptr_q[d];
        step_stride = step_stride | stride_q[d];
      end
    end
  end

  assign next_ptr = step_ptr + step_stride;
  assign last_o = &at_bound;
  assign valid_o = active_q;
  assign addr_o = ptr_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (load_i) begin
      active_q <= 1'b1;
    end else if (stop_i || (step_i && last_o)) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_job_regs
    if (load_i) begin
      dims_q <= dims_i;
      bound_q <= bound_i;
      stride_q <= stride_i;
    end
  end

  // Dimension d restarts from the new position when it is at or below the stepping one.
  always_comb begin : proc_restart
    logic seen;
    seen = 1'b0;
    for (int d = Dims - 1; d >= 0; d--) begin
      seen = seen || step_dim[d];
      restart[d] = seen;
    end
  end

  // Counters and pointers: datapath with load and step enables.
  always_ff @(posedge clk_i) begin : proc_walk_regs
    if (load_i) begin
      cnt_q <= '0;
      for (int unsigned d = 0; d < Dims; d++) begin
        ptr_q[d] <= base_i;
      end
    end else if (step_i && active_q && !last_o) begin
      for (int unsigned d = 0; d < Dims; d++) begin
        if (restart[d]) begin
          ptr_q[d] <= next_ptr;
          cnt_q[d] <= step_dim[d] ? cnt_q[d] + 32'd1 : 32'd0;
        end
      end
    end
  end

endmodule
