// nj_stream_formal_props: proved properties of a stream unit's read credits (nj_stream;
// bound from nj_stream_formal_bind.sv in simulation, instantiated by the proof harness in
// dv/formal).
//
// Interface rules of the FP subsystem and the TCDM (assumptions in the proof, assertions in
// simulation): rd_pop_i only while rd_valid_o; wr_reserve_i only while wr_ready_o;
// wr_push_i only into a reserved slot (one held or reserved in the same cycle); no write
// reservation while the running job is a read job with elements left (a program writes a
// stream register only while its job writes: wr_ready_o is registered, so a reservation
// in the cycle a read request is loaded would put both directions into the FIFO); a grant
// only for a presented request. A read credit is held by a read in the request register or in the
// two-stage grant record (responses outstanding) that is not dropped by a flush. Properties:
// the credits in use never exceed the free FIFO entries (reads in flight plus FIFO entries
// stay within Depth: 4 at edge_main, 2 at sensor_node); the unit's own count of credits in
// use (rd_used_i) stays within Depth in read mode and is zero in write mode; a request is
// loaded with a read only when a credit is free; and no response without a credit: every
// read response that enters the FIFO finds a free entry. Under FORMAL the rules are
// assumptions and the properties immediate assertions; otherwise all are concurrent
// assertions.
module nj_stream_formal_props #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    // FP subsystem side
    input logic                rd_valid_o,
    input logic                rd_pop_i,
    input logic                wr_ready_o,
    input logic                wr_reserve_i,
    input logic                wr_push_i,
    input logic [CntWidth-1:0] wr_resv_i,
    // TCDM side
    input logic                tcdm_req_valid_o,
    input logic                tcdm_gnt_i,
    // credit state: request register and grant record (valid, read, dropped), FIFO
    input logic                req_valid_i,
    input logic                req_read_i,
    input logic                req_drop_i,
    input logic [         1:0] stage_valid_i,
    input logic [         1:0] stage_read_i,
    input logic [         1:0] stage_drop_i,
    input logic                req_load_i,
    input logic                agen_valid_i,
    input logic                job_write_i,
    input logic [CntWidth-1:0] fifo_count_i,
    input logic                fifo_pop_i,
    input logic                rsp_read_push_i,
    input logic [CntWidth:0]   rd_used_i,
    input logic                mode_wr_i
);

  logic [CntWidth:0] in_flight;
  logic [CntWidth:0] held;
  logic              pop_legal;
  logic              reserve_legal;
  logic              push_legal;
  logic              dir_legal;
  logic              gnt_legal;

  assign in_flight = (CntWidth + 1)'(req_valid_i && req_read_i && !req_drop_i) +
                     (CntWidth + 1)'(stage_valid_i[0] && stage_read_i[0] && !stage_drop_i[0]) +
                     (CntWidth + 1)'(stage_valid_i[1] && stage_read_i[1] && !stage_drop_i[1]);
  assign held = in_flight + (CntWidth + 1)'(fifo_count_i);

  assign pop_legal = !rd_pop_i || rd_valid_o;
  assign reserve_legal = !wr_reserve_i || wr_ready_o;
  assign push_legal = !wr_push_i || (wr_resv_i != '0) || wr_reserve_i;
  assign dir_legal = !wr_reserve_i || !agen_valid_i || job_write_i;
  assign gnt_legal = !tcdm_gnt_i || tcdm_req_valid_o;

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (pop_legal);
      assume (reserve_legal);
      assume (push_legal);
      assume (dir_legal);
      assume (gnt_legal);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (held <= (CntWidth + 1)'(Depth));
      if (!mode_wr_i) assert (rd_used_i <= (CntWidth + 1)'(Depth));
      if (mode_wr_i) assert (in_flight == '0);
      if (req_load_i && !job_write_i)
        assert (!mode_wr_i && (held - (CntWidth + 1)'(fifo_pop_i) < (CntWidth + 1)'(Depth)));
      if (rsp_read_push_i) assert ((fifo_count_i < CntWidth'(Depth)) || fifo_pop_i);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (rsp_read_push_i && (fifo_count_i == CntWidth'(Depth - 1)) && (in_flight == 2'd2));
    end
  end
`else
  a_pop_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_legal)
  else $error("stream: rd_pop_i without rd_valid_o");

  a_reserve_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_legal)
  else $error("stream: wr_reserve_i without wr_ready_o");

  a_push_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_legal)
  else $error("stream: wr_push_i without a reserved slot");

  a_dir_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_legal)
  else $error("stream: write slot reserved while a read job runs");

  a_gnt_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_legal)
  else $error("stream: grant without a request");

  a_credits_free_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held <= (CntWidth + 1)'(Depth))
  else $error("stream: %0d reads in flight with %0d FIFO entries", in_flight, fifo_count_i);

  a_rd_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mode_wr_i |-> rd_used_i <= (CntWidth + 1)'(Depth))
  else $error("stream: %0d read credits in use", rd_used_i);

  a_write_mode_no_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_wr_i |-> in_flight == '0)
  else $error("stream: reads in flight in write mode");

  a_load_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_load_i && !job_write_i |->
    !mode_wr_i && (held - (CntWidth + 1)'(fifo_pop_i) < (CntWidth + 1)'(Depth)))
  else $error("stream: read loaded without a free credit");

  a_rsp_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_read_push_i |-> (fifo_count_i < CntWidth'(Depth)) || fifo_pop_i)
  else $error("stream: read response without a free FIFO entry");
`endif

endmodule
