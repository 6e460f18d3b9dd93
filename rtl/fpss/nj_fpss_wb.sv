// nj_fpss_wb: write-back of FPU results and the FP write trace.
//
// Every FPU result is taken in the cycle it appears (the FPU output is never back-pressured;
// its destination has reserved room): an FP destination goes to register-file port A
// (NaN-boxed when the tag says FP32 at Flen 64), a stream destination to the stream unit's
// push port, an integer destination into the sync path; the flags go to fflags. Port B (FP
// loads) comes from the FP LSU. Both ports write one trace record each; the records pass
// through an 8-entry queue to the single trace port (one per cycle); records hold Flen bits
// and the trace port's data leaves its register (at Flen 32 its upper half is the constant
// NaN-box). Latency: zero from the FPU output to the register-file write enable; trace
// records one cycle or more.
module nj_fpss_wb #(
    parameter int unsigned Flen = 64,
    parameter int unsigned NumStreams = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // FPU result
    input  logic                           fpu_out_valid_i,
    input  nj_fp_pkg::nj_fpu_rsp_t         fpu_out_rsp_i,
    input  logic [NumStreams-1:0]          fpu_out_strm_push_i,  // FPU register, per stream
    input  logic [4:0]                     int_rd_i,
    // port A
    output logic                           wb_a_we_o,
    output logic [4:0]                     wb_a_rd_o,
    output logic [Flen-1:0]                wb_a_data_o,
    // port B (from the FP LSU)
    input  logic                           wb_b_we_i,
    input  logic [4:0]                     wb_b_rd_i,
    input  logic [Flen-1:0]                wb_b_data_i,
    // write streams
    output logic [NumStreams-1:0]          strm_wr_push_o,
    output logic [NumStreams-1:0][63:0]    strm_wr_data_o,
    // integer result and flags
    output logic                           int_valid_o,
    output logic                           strm_valid_o,
    output nj_pkg::nj_sync_rsp_t           int_rsp_o,
    output logic                           flags_valid_o,
    output nj_fp_pkg::nj_fp_flags_t        flags_o,
    // trace
    output nj_pkg::nj_trace_fp_wb_t        trace_wb_o,
    output logic                           trace_overflow_o
);

  import nj_fpss_pkg::*;

  localparam int unsigned TraceDepth = 8;
  localparam int unsigned TracePtrWidth = $clog2(TraceDepth);

  typedef struct packed {
    logic [4:0]      rd;
    logic [Flen-1:0] data;
  } trace_rec_t;

  nj_fpss_dest_e       kind;
  logic [63:0]         value;
  trace_rec_t          trace_q[TraceDepth];
  logic [TracePtrWidth-1:0] trace_wr_q;
  logic [TracePtrWidth-1:0] trace_rd_q;
  logic [TracePtrWidth:0]   trace_cnt_q;
  logic [TracePtrWidth:0]   trace_cnt_d;
  logic                trace_pop;
  logic                trace_valid_q;
  trace_rec_t          trace_out_q;
  logic [1:0]          trace_push_cnt;

  assign kind = nj_fpss_dest_e'(fpu_out_rsp_i.tag[6:5]);
  assign value = fpu_out_rsp_i.tag[7] ? {32'hffff_ffff, fpu_out_rsp_i.result[31:0]}
                                      : fpu_out_rsp_i.result;

  assign wb_a_we_o = fpu_out_valid_i && (kind == DestFp);
  assign wb_a_rd_o = fpu_out_rsp_i.tag[4:0];
  assign wb_a_data_o = Flen'(value);

  // The push strobes are the FPU's register of the valid output's tag decode.
  always_comb begin : proc_stream_push
    for (int unsigned s = 0; s < NumStreams; s++) begin
      strm_wr_push_o[s] = fpu_out_strm_push_i[s];
      strm_wr_data_o[s] = 64'(Flen'(value));
    end
  end

  assign int_valid_o = fpu_out_valid_i && (kind == DestInt);
  assign strm_valid_o = fpu_out_valid_i && (kind == DestStream);
  assign int_rsp_o.rd = int_rd_i;
  assign int_rsp_o.data = fpu_out_rsp_i.result[31:0];
  assign int_rsp_o.discard = 1'b0;
  assign flags_valid_o = fpu_out_valid_i;
  assign flags_o = fpu_out_rsp_i.flags;

  // Trace queue: up to two pushes (port A first) and one pop per cycle.
  assign trace_push_cnt = 2'(wb_a_we_o) + 2'(wb_b_we_i);
  assign trace_pop = (trace_cnt_q != '0);
  assign trace_cnt_d = trace_cnt_q + (TracePtrWidth + 1)'(trace_push_cnt) -
                       (TracePtrWidth + 1)'(trace_pop);
  assign trace_overflow_o = (trace_cnt_d > (TracePtrWidth + 1)'(TraceDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_trace_ctrl
    if (!rst_ni) begin
      trace_wr_q <= '0;
      trace_rd_q <= '0;
      trace_cnt_q <= '0;
      trace_valid_q <= 1'b0;
      trace_out_q <= '0;
    end else begin
      trace_wr_q <= trace_wr_q + TracePtrWidth'(trace_push_cnt);
      trace_rd_q <= trace_rd_q + TracePtrWidth'(trace_pop);
      trace_cnt_q <= trace_cnt_d;
      trace_valid_q <= trace_pop;
      if (trace_pop) begin
        trace_out_q <= trace_q[trace_rd_q];
      end
    end
  end

  // At Flen 32 every register value is FP32; the trace shows it NaN-boxed to 64 bits. The
  // box is a constant, not a register bit, so the port has no register with a fan-out of 32.
  function automatic logic [63:0] trace_value(logic [Flen-1:0] data);
    if (Flen == 32) return {32'hffff_ffff, 32'(data)};
    return 64'(data);
  endfunction

  assign trace_wb_o.valid = trace_valid_q;
  assign trace_wb_o.rd = trace_out_q.rd;
  assign trace_wb_o.data = trace_value(trace_out_q.data);

  always_ff @(posedge clk_i) begin : proc_trace_mem
    if (wb_a_we_o) begin
      trace_q[trace_wr_q] <= '{rd: wb_a_rd_o, data: wb_a_data_o};
    end
    if (wb_b_we_i) begin
      trace_q[trace_wr_q+TracePtrWidth'(wb_a_we_o)] <= '{rd: wb_b_rd_i, data: wb_b_data_i};
    end
  end

endmodule
