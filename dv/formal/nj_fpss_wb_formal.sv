// nj_fpss_wb_formal: proof harness of the write-back nj_fpss_wb for SymbiYosys.
//
// Free inputs: the FPU result (valid, result, flags, tag), the integer rd (the sync path's
// queue head), port B's writes (FP LSU) and the tracked-record choice. Assumed (FPU and
// issue stage rules): the FPU's push strobes are its register of "valid and the tag names
// write stream s" (nj_fpu_checker's a_strm_push), a stream tag names a stream below
// NumStreams; S0 issues at most one FP register writer per cycle (issue_i), every port-A or
// port-B write is of a writer issued in an earlier cycle, and at most MaxOwed writers are
// issued and not written. Reset is asserted in the first cycle and may be asserted again
// at any time. Proved: every FPU result goes to exactly the destination its tag names (port
// A with rd and the value NaN-boxed per tag[7], Flen bits; the push port of stream tag[1:0]
// with that value; the sync path with int_rd_i and result[31:0]; nothing for DestNone) and
// its flags to fflags; the trace queue never overflows, shows records only while it holds
// one, one per cycle while it holds one, and a tracked record (port A or B, picked by
// track_i and track_b_i) once, behind exactly the records written before it (port A before
// port B in one cycle), with its rd and data (64 bits; at Flen 32 the upper half all ones).
// Without FORMAL the same properties are concurrent assertions.
module nj_fpss_wb_formal #(
    parameter int unsigned Flen = 64,
    parameter int unsigned NumStreams = 3,
    parameter int unsigned MaxOwed = 8
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   fpu_out_valid_i,
    input nj_fp_pkg::nj_fpu_rsp_t fpu_out_rsp_i,
    input logic [            4:0] int_rd_i,
    input logic                   wb_b_we_i,
    input logic [            4:0] wb_b_rd_i,
    input logic [       Flen-1:0] wb_b_data_i,
    input logic                   issue_i,
    input logic                   track_i,
    input logic                   track_b_i
);

  import nj_fpss_pkg::*;

  localparam int unsigned TraceDepth = 8;
  localparam int unsigned CntWidth = 4;
  localparam int unsigned OwedWidth = $clog2(MaxOwed + 3);

  // Tracked record: in the trace queue, or not followed.
  typedef enum logic {
    TrkIdle   = 1'b0,
    TrkQueued = 1'b1
  } trk_state_e;

  logic                                  wb_a_we;
  logic                 [           4:0] wb_a_rd;
  logic                 [      Flen-1:0] wb_a_data;
  logic                 [NumStreams-1:0] strm_push_in;
  logic                 [NumStreams-1:0] strm_push;
  logic                 [NumStreams-1:0] [63:0] strm_data;
  logic                                  int_valid;
  logic                                  strm_valid;
  nj_pkg::nj_sync_rsp_t                  int_rsp;
  logic                                  flags_valid;
  nj_fp_pkg::nj_fp_flags_t               flags;
  nj_pkg::nj_trace_fp_wb_t               trace;
  logic                                  trace_overflow;

  // The FPU's push strobes, as its output register holds them (FPU chapter).
  always_comb begin : proc_push_in
    for (int unsigned s = 0; s < NumStreams; s++) begin
      strm_push_in[s] = fpu_out_valid_i && (fpu_out_rsp_i.tag[6:5] == DestStream) &&
          (fpu_out_rsp_i.tag[1:0] == 2'(s));
    end
  end

  nj_fpss_wb #(
      .Flen      (Flen),
      .NumStreams(NumStreams)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fpu_out_valid_i    (fpu_out_valid_i),
      .fpu_out_rsp_i      (fpu_out_rsp_i),
      .fpu_out_strm_push_i(strm_push_in),
      .int_rd_i           (int_rd_i),
      .wb_a_we_o          (wb_a_we),
      .wb_a_rd_o          (wb_a_rd),
      .wb_a_data_o        (wb_a_data),
      .wb_b_we_i          (wb_b_we_i),
      .wb_b_rd_i          (wb_b_rd_i),
      .wb_b_data_i        (wb_b_data_i),
      .strm_wr_push_o     (strm_push),
      .strm_wr_data_o     (strm_data),
      .int_valid_o        (int_valid),
      .strm_valid_o       (strm_valid),
      .int_rsp_o          (int_rsp),
      .flags_valid_o      (flags_valid),
      .flags_o            (flags),
      .trace_wb_o         (trace),
      .trace_overflow_o   (trace_overflow)
  );

  // Expected destination of the FPU result (FP subsystem chapter, FPU tags and write-back).
  nj_fpss_dest_e                  kind;
  logic                           exp_fp;
  logic                           exp_int;
  logic                           exp_strm;
  logic          [NumStreams-1:0] exp_push;
  logic          [          63:0] exp_boxed;
  logic          [      Flen-1:0] exp_value;
  logic          [           1:0] dest_count;

  assign kind = nj_fpss_dest_e'(fpu_out_rsp_i.tag[6:5]);
  assign exp_fp = fpu_out_valid_i && (kind == DestFp);
  assign exp_int = fpu_out_valid_i && (kind == DestInt);
  assign exp_strm = fpu_out_valid_i && (kind == DestStream);
  assign exp_boxed = fpu_out_rsp_i.tag[7] ? {32'hffff_ffff, fpu_out_rsp_i.result[31:0]} :
                                            fpu_out_rsp_i.result;
  assign exp_value = exp_boxed[Flen-1:0];
  assign dest_count = 2'(wb_a_we) + 2'(|strm_push) + 2'(int_valid);

  always_comb begin : proc_exp_push
    exp_push = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (exp_strm && (fpu_out_rsp_i.tag[1:0] == 2'(s))) exp_push[s] = 1'b1;
    end
  end

  // A register value as the trace shows it: 64 bits, FP32 at Flen 32 NaN-boxed.
  function automatic logic [63:0] trace_view(logic [Flen-1:0] data);
    logic [63:0] view;
    view = 64'(data);
    if (Flen == 32) view[63:32] = 32'hffff_ffff;
    return view;
  endfunction

  // Writers issued and not written, records written and not yet shown on the trace port.
  logic [ OwedWidth-1:0] owed_q;
  logic [ OwedWidth-1:0] owed_d;
  logic [           1:0] push_cnt;
  logic [  CntWidth-1:0] rec_q;
  trk_state_e            trk_state_q;
  logic [  CntWidth-1:0] trk_ahead_q;  // records ahead of the tracked one, not yet shown
  logic                  trk_new_q;  // the tracked record was written in the previous cycle
  logic [           4:0] trk_rd_q;
  logic [      Flen-1:0] trk_value_q;
  logic [          63:0] trk_data;  // as the trace port shows it
  logic [           2:0] trk_slot_q;  // trace queue entry written with the tracked record
  logic                  trk_start;
  logic                  trk_shown;
  logic                  trk_behind_a_q;  // tracked from port B beside a port-A write

  assign push_cnt = 2'(wb_a_we) + 2'(wb_b_we_i);
  assign owed_d = owed_q + OwedWidth'(issue_i) - OwedWidth'(push_cnt);
  assign trk_start = track_i && (trk_state_q == TrkIdle) && (track_b_i ? wb_b_we_i : wb_a_we);
  assign trk_shown = (trk_state_q == TrkQueued) && trace.valid && (trk_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_count
    if (!rst_ni) begin
      owed_q <= '0;
      rec_q  <= '0;
    end else begin
      owed_q <= owed_d;
      rec_q  <= rec_q + CntWidth'(push_cnt) - CntWidth'(trace.valid);
    end
  end

  // The tracked record: the records ahead of it count down as the trace port shows them.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track_state
    if (!rst_ni) begin
      trk_state_q <= TrkIdle;
      trk_ahead_q <= '0;
      trk_new_q   <= 1'b0;
    end else begin
      trk_new_q <= trk_start;
      if (trk_start) begin
        trk_state_q <= TrkQueued;
        trk_ahead_q <= rec_q - CntWidth'(trace.valid) + CntWidth'(track_b_i && wb_a_we);
      end else if (trk_shown) begin
        trk_state_q <= TrkIdle;
      end else if ((trk_state_q == TrkQueued) && trace.valid) begin
        trk_ahead_q <= trk_ahead_q - 1'b1;
      end
    end
  end

  assign trk_data = trace_view(trk_value_q);

  always_ff @(posedge clk_i) begin : proc_track_data
    if (trk_start) begin
      trk_rd_q   <= track_b_i ? wb_b_rd_i : fpu_out_rsp_i.tag[4:0];
      trk_value_q <= track_b_i ? wb_b_data_i : exp_value;
      trk_slot_q <= u_dut.trace_wr_q + 3'(track_b_i && wb_a_we);
      trk_behind_a_q <= track_b_i && wb_a_we;
    end
  end

  // Rules of the FPU and the issue stage.
  logic env_ok;
  assign env_ok = (!exp_strm || (32'(fpu_out_rsp_i.tag[1:0]) < NumStreams)) &&
                  (OwedWidth'(push_cnt) <= owed_q) && (owed_d <= OwedWidth'(MaxOwed));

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
      // Every FPU result to exactly the destination its tag names.
      assert (wb_a_we == exp_fp);
      assert (int_valid == exp_int);
      assert (strm_valid == exp_strm);
      assert (strm_push == exp_push);
      assert (dest_count == 2'(fpu_out_valid_i && (kind != DestNone)));
      if (wb_a_we) assert ((wb_a_rd == fpu_out_rsp_i.tag[4:0]) && (wb_a_data == exp_value));
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (strm_push[s]) assert (strm_data[s] == 64'(exp_value));
      end
      if (int_valid) begin
        assert ((int_rsp.rd == int_rd_i) && (int_rsp.data == fpu_out_rsp_i.result[31:0]));
        assert (!int_rsp.discard);
      end
      assert (flags_valid == fpu_out_valid_i);
      if (flags_valid) assert (flags == fpu_out_rsp_i.flags);
      // The trace queue.
      assert (!trace_overflow);
      assert (rec_q <= CntWidth'(TraceDepth + 1));
      assert (rec_q == CntWidth'(u_dut.trace_cnt_q) + CntWidth'(trace.valid));
      if (trace.valid) assert (rec_q != '0);
      // Lemmas: the pointers are the count apart; records held plus writers owed stay
      // within one above MaxOwed.
      assert (u_dut.trace_wr_q == u_dut.trace_rd_q + 3'(u_dut.trace_cnt_q));
      assert (32'(u_dut.trace_cnt_q) + 32'(owed_q) <= MaxOwed + 1);
      if (Flen == 32) assert (trace.data[63:32] == 32'hffff_ffff);
      // The tracked record.
      if (trk_state_q == TrkQueued) assert (trk_ahead_q < rec_q);
      if (trk_state_q == TrkQueued && !trk_new_q) assert (trace.valid);
      if (trk_shown) assert ((trace.rd == trk_rd_q) && (trace.data == trk_data));
      // Lemma: until it is shown, the tracked record waits in its entry, the records ahead
      // of it between the read pointer and that entry.
      if (trk_state_q == TrkQueued && !trk_shown) begin
        assert (trk_slot_q == u_dut.trace_rd_q + 3'(trk_ahead_q - CntWidth'(trace.valid)));
        assert ((u_dut.trace_q[trk_slot_q].rd == trk_rd_q) &&
                (u_dut.trace_q[trk_slot_q].data == trk_value_q));
      end
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (rec_q == CntWidth'(TraceDepth + 1));
      cover (trk_shown && trk_behind_a_q && (rec_q == CntWidth'(2)));
      cover (trk_state_q == TrkQueued && trk_ahead_q == CntWidth'(TraceDepth - 1));
      cover (wb_a_we && fpu_out_rsp_i.tag[7] && wb_b_we_i);
      cover (strm_push[NumStreams-1] && fpu_out_rsp_i.tag[7]);
      cover (int_valid && fpu_out_rsp_i.flags != '0);
    end
  end
`else
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  a_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_a_we == exp_fp && int_valid == exp_int && strm_valid == exp_strm &&
      strm_push == exp_push && dest_count == 2'(fpu_out_valid_i && (kind != DestNone)));

  a_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_a_we |-> wb_a_rd == fpu_out_rsp_i.tag[4:0] && wb_a_data == exp_value);

  for (genvar s = 0; s < NumStreams; s++) begin : gen_a_strm_data
    a_strm_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        strm_push[s] |-> strm_data[s] == 64'(exp_value));
  end

  a_int :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int_valid |-> int_rsp.rd == int_rd_i && int_rsp.data == fpu_out_rsp_i.result[31:0] &&
      !int_rsp.discard);

  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flags_valid == fpu_out_valid_i && (!flags_valid || flags == fpu_out_rsp_i.flags));

  a_trace_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !trace_overflow && rec_q <= CntWidth'(TraceDepth + 1));

  a_trace_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_q == CntWidth'(u_dut.trace_cnt_q) + CntWidth'(trace.valid) &&
      (!trace.valid || rec_q != '0));

  a_trace_box :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      Flen == 32 |-> trace.data[63:32] == 32'hffff_ffff);

  a_trk_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkQueued |-> trk_ahead_q < rec_q);

  a_trk_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkQueued && !trk_new_q |-> trace.valid);

  a_trk_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_shown |-> trace.rd == trk_rd_q && trace.data == trk_data);

  a_lemma_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.trace_wr_q == u_dut.trace_rd_q + 3'(u_dut.trace_cnt_q) &&
      32'(u_dut.trace_cnt_q) + 32'(owed_q) <= MaxOwed + 1);

  a_lemma_trk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkQueued && !trk_shown |->
      trk_slot_q == u_dut.trace_rd_q + 3'(trk_ahead_q - CntWidth'(trace.valid)) &&
      u_dut.trace_q[trk_slot_q].rd == trk_rd_q && u_dut.trace_q[trk_slot_q].data == trk_value_q);

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rec_q == CntWidth'(TraceDepth + 1));

  c_trk_behind_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trk_shown && trk_behind_a_q && (rec_q == CntWidth'(2)));
`endif

endmodule
