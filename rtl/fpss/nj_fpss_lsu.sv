// nj_fpss_lsu: FP load/store unit (flw, fld, fsw, fsd; TCDM only).
//
// S0 pushes an access into a two-entry request queue (nj_skid_buffer: the TCDM request and
// its payload leave a register, ready_o is a register, gnt_i only pops the queue). Granted
// accesses enter a two-stage record (TCDM latency 2). The response (data, error) enters the
// input register together with its record in the cycle it arrives (cycle g + 2 for a grant
// in g); nothing else uses tcdm_rsp_i. From that register, in g + 3: a load writes through
// write-back port B (FP32 NaN-boxed at Flen 64), a store is acknowledged, caq_pop_o pulses.
// The record always has room, so the queue's free slot is the only issue condition and one
// access per cycle is sustained. An error response: a load writes nothing, clears its
// pending bit and raises ld_err_o; a store raises st_err_o (both in g + 3, from the input
// register).
module nj_fpss_lsu #(
    parameter int unsigned Flen = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [2:0]           hart_idx_i,
    // from S0
    input  logic                 valid_i,
    output logic                 ready_o,
    input  logic                 store_i,
    input  logic                 double_i,
    input  logic [31:0]          addr_i,
    input  logic [63:0]          wdata_i,
    input  logic [4:0]           rd_i,
    input  logic                 box_i,
    // TCDM master
    output logic                 tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t tcdm_req_o,
    input  logic                 tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t tcdm_rsp_i,
    // load write-back (port B) and pending-bit clear
    output logic                 wb_we_o,
    output logic [4:0]           wb_rd_o,
    output logic [Flen-1:0]      wb_data_o,
    output logic                 pend_clr_o,
    // completion and errors
    output logic                 caq_pop_o,
    output logic                 ld_err_o,
    output logic                 st_err_o,
    output logic                 idle_o
);

  import nj_pkg::*;

  typedef struct packed {
    logic       load;
    logic [4:0] rd;
    logic       half;    // FP32 access to the upper half of the word
    logic       single;  // FP32 access
    logic       box;
  } meta_t;

  typedef struct packed {
    nj_tcdm_req_t req;
    meta_t        meta;
  } entry_t;

  typedef struct packed {
    logic  valid;
    meta_t meta;
  } stage_t;

  entry_t       push_entry;
  entry_t       head_entry;
  logic         head_valid;
  stage_t [1:0] stage_q;
  // Input register of the response (stage 2 of the record).
  logic         rsp_valid_q;
  logic         rsp_err_q;
  meta_t        rsp_meta_q;
  logic [63:0]  rsp_data_q;
  logic [31:0]  rsp_half;

  always_comb begin : proc_push_entry
    push_entry.req.addr = addr_i[18:3];
    push_entry.req.we = store_i;
    push_entry.req.be = double_i ? 8'hff : (addr_i[2] ? 8'hf0 : 8'h0f);
    push_entry.req.wdata = double_i ? wdata_i : {2{wdata_i[31:0]}};
    push_entry.req.amo = TcdmAmoNone;
    push_entry.req.hart = hart_idx_i;
    push_entry.meta.load = !store_i;
    push_entry.meta.rd = rd_i;
    push_entry.meta.half = addr_i[2];
    push_entry.meta.single = !double_i;
    push_entry.meta.box = box_i;
  end

  nj_skid_buffer #(
      .data_t(entry_t)
  ) u_req_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_i),
      .in_ready_o (ready_o),
      .in_data_i  (push_entry),
      .out_valid_o(head_valid),
      .out_ready_i(tcdm_gnt_i),
      .out_data_o (head_entry)
  );

  assign tcdm_req_valid_o = head_valid;
  assign tcdm_req_o = head_entry.req;

  // Grant record: stage 0 is the cycle after the grant, stage 1 the response cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_regs
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0].valid <= head_valid && tcdm_gnt_i;
      stage_q[0].meta <= head_entry.meta;
      stage_q[1] <= stage_q[0];
    end
  end

  // Input register: the response arrives from the crossbar's response mux late in its cycle
  // (after the bank's correction), so it is only registered here; write-back, the bypass,
  // the pending-bit clear and the abort all start from this register.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_ctrl_regs
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q <= 1'b0;
    end else begin
      rsp_valid_q <= stage_q[1].valid;
      rsp_err_q <= stage_q[1].valid && tcdm_rsp_i.err;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data_regs
    if (stage_q[1].valid) begin
      rsp_meta_q <= stage_q[1].meta;
    end
    if (stage_q[1].valid && stage_q[1].meta.load) begin
      rsp_data_q <= tcdm_rsp_i.rdata;
    end
  end

  assign rsp_half = rsp_meta_q.half ? rsp_data_q[63:32] : rsp_data_q[31:0];

  always_comb begin : proc_wb
    logic [63:0] value;
    value = rsp_meta_q.single ? {32'hffff_ffff, rsp_half} : rsp_data_q;
    if (!rsp_meta_q.box) begin
      value = rsp_meta_q.single ? {32'h0, rsp_half} : rsp_data_q;
    end
    wb_data_o = Flen'(value);
    wb_rd_o = rsp_meta_q.rd;
    wb_we_o = rsp_valid_q && rsp_meta_q.load && !rsp_err_q;
    pend_clr_o = rsp_valid_q && rsp_meta_q.load && rsp_err_q;
    ld_err_o = rsp_valid_q && rsp_meta_q.load && rsp_err_q;
    st_err_o = rsp_valid_q && !rsp_meta_q.load && rsp_err_q;
  end

  // One pulse per completed access, in order, from the input register.
  assign caq_pop_o = rsp_valid_q;
  assign idle_o = !head_valid && !stage_q[0].valid && !stage_q[1].valid && !rsp_valid_q &&
                  ready_o;

endmodule
