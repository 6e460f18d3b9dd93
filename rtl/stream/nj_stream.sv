// nj_stream: stream unit (one TCDM master) of a core complex.
//
// Configuration registers written and read over the scfg port (register map in the stream
// chapter), a running job in the address generator and one shadow job behind it, a request
// register (req and payload leave it; gnt only frees it), a two-stage record of grants
// (TCDM latency 2) and the data FIFO with one credit per entry. Read job: the FIFO fills
// from responses and the FP subsystem pops elements (each delivered repeat + 1 times);
// write job: the FP subsystem reserves slots at issue and pushes results, the unit writes
// them. Sustained rate one element per cycle with four credits: grant t, response t + 2,
// FIFO write at the end of t + 2, pop t + 3, next request on that credit presented t + 4.
// scfg_ready_o is a register (low while the shadow job is full); read data is valid one
// cycle after acceptance. Errors: a bad element address is never accessed (status ERROR;
// a read job ends with one erroneous entry), an error response is flagged in its entry and
// raised only when popped; flush_i discards jobs and data and drops outstanding responses.
module nj_stream #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [2:0]           hart_idx_i,
    // configuration port
    input  logic                 scfg_valid_i,
    input  nj_pkg::nj_scfg_req_t scfg_req_i,
    output logic                 scfg_ready_o,
    output nj_pkg::nj_scfg_rsp_t scfg_rsp_o,
    // TCDM master
    output logic                 tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t tcdm_req_o,
    input  logic                 tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t tcdm_rsp_i,
    // read elements to the FP subsystem
    output logic                 rd_valid_o,
    output logic [63:0]          rd_data_o,
    output logic                 rd_err_o,
    input  logic                 rd_pop_i,
    // write elements from the FP subsystem
    output logic                 wr_ready_o,
    input  logic                 wr_reserve_i,
    input  logic                 wr_push_i,
    input  logic [63:0]          wr_data_i,
    // control and status
    input  logic                 flush_i,
    output logic                 drained_o,
    output logic                 active_o,
    output logic                 wr_err_o
);

  import nj_pkg::*;

  localparam int unsigned Dims = Cfg.StreamDims;
  localparam int unsigned Depth = Cfg.StreamFifoDepth;
  localparam int unsigned DimWidth = (Dims > 1) ? $clog2(Dims) : 1;
  localparam int unsigned CntWidth = $clog2(Depth + 1);
  localparam logic Flen64 = (Cfg.Flen == 64);
  localparam logic [11:0] WindowTag = Cfg.ClusterBase[31:20];
  localparam logic [19:0] TcdmLimit = 20'(Cfg.TcdmBytes);

  if (Dims < 1 || Dims > 4) begin : gen_dims_check
    $error("nj_stream: StreamDims must be 1 to 4");
  end
  if (Depth < 2 || Depth > 8 || !nj_cfg_pkg::is_pow2(Depth)) begin : gen_depth_check
    $error("nj_stream: StreamFifoDepth must be 2, 4 or 8");
  end
  if (Cfg.TcdmBytes >= 32'h10_0000) begin : gen_tcdm_check
    $error("nj_stream: TcdmBytes must fit the 1 MiB window");
  end

  // Register indices (stream chapter).
  localparam logic [4:0] RegStatus = 5'd0;
  localparam logic [4:0] RegRepeat = 5'd1;

  typedef struct packed {
    logic       read;
    logic       half;
    logic [7:0] rep;
    logic       bad;   // address check failed: not presented, answered by the unit
    logic       drop;  // flushed: the response is discarded
  } meta_t;

  typedef struct packed {
    logic  valid;
    meta_t meta;
  } stage_t;

  typedef struct packed {
    logic [31:0]           base;
    logic [DimWidth-1:0]   dims;
    logic                  write;
    logic [7:0]            rep;
    logic [Dims-1:0][31:0] bound;
    logic [Dims-1:0][31:0] stride;
  } job_t;

  // Configuration and status.
  logic [7:0]            rep_cfg_q;
  logic [Dims-1:0][31:0] bound_cfg_q;
  logic [Dims-1:0][31:0] stride_cfg_q;
  logic [31:0]           last_base_q;
  logic                  error_q;
  logic                  done_q;
  logic                  flushed_q;
  logic                  busy_q;
  logic                  ready_q;
  logic                  rsp_valid_q;
  logic [31:0]           rsp_data_q;
  logic [31:0]           rsp_data_d;
  // Jobs.
  logic                  shadow_valid_q;
  logic                  shadow_valid_d;
  job_t                  shadow_q;
  logic                  job_write_q;
  logic [7:0]            job_rep_q;
  logic                  job_err_q;
  job_t                  launch_job;
  job_t                  agen_job;
  logic                  agen_load;
  logic                  agen_valid;
  logic [31:0]           agen_addr;
  logic                  agen_last;
  logic                  agen_stop;
  logic                  agen_free;
  // Request register and grant record.
  logic                  req_valid_q;
  nj_tcdm_req_t          req_q;
  meta_t                 req_meta_q;
  logic                  req_gnt;
  logic                  req_free;
  logic                  req_load;
  nj_tcdm_req_t          req_new;
  meta_t                 req_new_meta;
  stage_t [1:0]          stage_q;
  stage_t [1:0]          stage_d;
  logic                  req_valid_d;
  logic                  req_write_d;
  logic                  req_bad_d;
  // Address check.
  logic                  addr_bad;
  // FIFO.
  logic                  fifo_push;
  logic [63:0]           fifo_push_data;
  logic                  fifo_push_err;
  logic                  fifo_pop;
  logic [63:0]           fifo_head_data;
  logic                  fifo_head_err;
  logic [7:0]            fifo_head_rep;
  logic [CntWidth-1:0]   fifo_count;
  logic [CntWidth-1:0]   fifo_count_d;
  logic [7:0]            rep_cnt_q;
  logic                  rd_last_rep;
  logic                  mode_wr_q;
  logic                  mode_wr_d;
  logic [CntWidth-1:0]   wr_resv_q;
  logic [CntWidth-1:0]   wr_resv_d;
  logic                  rd_valid_q;
  logic                  wr_ready_q;
  logic                  drained_q;
  logic                  wr_err_q;
  // Credits.
  logic [CntWidth:0]     rd_used;
  logic [CntWidth:0]     rd_leave;
  logic [CntWidth:0]     rd_used_d;
  logic                  rd_credit_ok;
  logic                  wr_data_ok;
  // Response.
  logic                  rsp_read_push;
  logic                  rsp_write_err;
  logic [63:0]           rsp_data;
  // scfg decode.
  logic                  acc;
  logic                  acc_write;
  logic                  launch;
  logic [1:0]            launch_dim;
  logic                  busy;
  logic                  busy_d;

  // -------------------------------------------------------------------------------------
  // Configuration port.
  // -------------------------------------------------------------------------------------
  assign acc = scfg_valid_i && ready_q;
  assign acc_write = acc && scfg_req_i.write;
  assign launch_dim = scfg_req_i.reg_idx[1:0];
  assign launch = acc_write && (scfg_req_i.reg_idx[4:3] == 2'b11) &&
                  (32'(launch_dim) < Dims);

  always_comb begin : proc_launch_job
    launch_job.base = scfg_req_i.wdata;
    launch_job.dims = DimWidth'(launch_dim);
    launch_job.write = scfg_req_i.reg_idx[2];
    launch_job.rep = rep_cfg_q;
    launch_job.bound = bound_cfg_q;
    launch_job.stride = stride_cfg_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cfg_regs
    if (!rst_ni) begin
      rep_cfg_q <= '0;
      bound_cfg_q <= '0;
      stride_cfg_q <= '0;
      last_base_q <= '0;
    end else if (acc_write) begin
      if (scfg_req_i.reg_idx == RegRepeat) begin
        rep_cfg_q <= scfg_req_i.wdata[7:0];
      end
      for (int unsigned d = 0; d < Dims; d++) begin
        if (scfg_req_i.reg_idx == 5'(2 + d)) bound_cfg_q[d] <= scfg_req_i.wdata;
        if (scfg_req_i.reg_idx == 5'(6 + d)) stride_cfg_q[d] <= scfg_req_i.wdata;
      end
      if (launch) begin
        last_base_q <= scfg_req_i.wdata;
      end
    end
  end

  always_comb begin : proc_read_data
    logic [31:0] value;
    value = '0;
    if (scfg_req_i.reg_idx == RegStatus) begin
      value = {28'h0, error_q, done_q, shadow_valid_q, busy_q};
    end
    if (scfg_req_i.reg_idx == RegRepeat) begin
      value = {24'h0, rep_cfg_q};
    end
    for (int unsigned d = 0; d < Dims; d++) begin
      if (scfg_req_i.reg_idx == 5'(2 + d)) value = bound_cfg_q[d];
      if (scfg_req_i.reg_idx == 5'(6 + d)) value = stride_cfg_q[d];
      if (scfg_req_i.reg_idx == 5'(24 + d)) value = last_base_q;
      if (scfg_req_i.reg_idx == 5'(28 + d)) value = last_base_q;
    end
    rsp_data_d = value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_regs
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= acc && !scfg_req_i.write;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (acc && !scfg_req_i.write) begin
      rsp_data_q <= rsp_data_d;
    end
  end

  assign scfg_rsp_o.valid = rsp_valid_q;
  assign scfg_rsp_o.rdata = rsp_data_q;
  assign scfg_ready_o = ready_q;

  // -------------------------------------------------------------------------------------
  // Jobs: running (address generator) and shadow.
  // -------------------------------------------------------------------------------------
  assign agen_stop = flush_i || (req_load && addr_bad && !job_write_q);
  assign agen_free = !agen_valid || agen_stop || (req_load && agen_last);
  assign agen_load = (shadow_valid_q && agen_free && !flush_i) || (launch && agen_free);
  assign agen_job = (shadow_valid_q && !flush_i) ? shadow_q : launch_job;

  // The shadow empties into a free generator; a launch that finds the generator busy fills
  // it (a launch never finds the shadow full: scfg_ready_o is low then).
  always_comb begin : proc_shadow_next
    shadow_valid_d = shadow_valid_q;
    if (flush_i || agen_free) begin
      shadow_valid_d = 1'b0;
    end
    if (launch && !agen_free) begin
      shadow_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_job_ctrl
    if (!rst_ni) begin
      shadow_valid_q <= 1'b0;
      job_write_q <= 1'b0;
      job_rep_q <= '0;
      job_err_q <= 1'b0;
    end else begin
      if (agen_load) begin
        job_write_q <= agen_job.write;
        job_rep_q <= agen_job.rep;
        job_err_q <= 1'b0;
      end else if (req_load && addr_bad) begin
        job_err_q <= 1'b1;
      end
      shadow_valid_q <= shadow_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_shadow_data
    if (launch && !agen_free) begin
      shadow_q <= launch_job;
    end
  end

  nj_stream_agen #(
      .Dims(Dims)
  ) u_agen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (agen_load),
      .base_i  (agen_job.base),
      .dims_i  (agen_job.dims),
      .bound_i (agen_job.bound),
      .stride_i(agen_job.stride),
      .step_i  (req_load),
      .stop_i  (agen_stop && !agen_load),
      .valid_o (agen_valid),
      .addr_o  (agen_addr),
      .last_o  (agen_last)
  );

  // -------------------------------------------------------------------------------------
  // Request register.
  // -------------------------------------------------------------------------------------
  // An element is accessed only inside the implemented TCDM and aligned to Flen/8 bytes.
  always_comb begin : proc_addr_check
    addr_bad = (agen_addr[31:20] != WindowTag) || (agen_addr[19:0] >= TcdmLimit);
    if (Flen64) begin
      addr_bad = addr_bad || (agen_addr[2:0] != 3'b000);
    end else begin
      addr_bad = addr_bad || (agen_addr[1:0] != 2'b00);
    end
    addr_bad = addr_bad || (job_write_q && job_err_q);
  end

  assign req_gnt = req_valid_q && (tcdm_gnt_i || req_meta_q.bad);
  assign req_free = !req_valid_q || req_gnt;

  // Read credits: request register, grant record and FIFO entries of a read job.
  always_comb begin : proc_rd_used
    rd_used = (CntWidth + 1)'(req_valid_q && req_meta_q.read) +
              (CntWidth + 1)'(stage_q[0].valid && stage_q[0].meta.read) +
              (CntWidth + 1)'(stage_q[1].valid && stage_q[1].meta.read) +
              (mode_wr_q ? '0 : (CntWidth + 1)'(fifo_count));
    rd_leave = (CntWidth + 1)'(rd_pop_i && rd_last_rep && !mode_wr_q) +
               (CntWidth + 1)'(stage_q[1].valid && stage_q[1].meta.read &&
                               stage_q[1].meta.drop);
  end

  assign rd_credit_ok = !mode_wr_q && (rd_used - rd_leave < (CntWidth + 1)'(Depth));
  assign wr_data_ok = mode_wr_q && (fifo_count != '0);
  assign req_load = req_free && agen_valid && !flush_i &&
                    (job_write_q ? wr_data_ok : rd_credit_ok);

  always_comb begin : proc_req_new
    req_new.addr = agen_addr[18:3];
    req_new.we = job_write_q;
    req_new.be = 8'hff;
    req_new.wdata = fifo_head_data;
    if (!Flen64) begin
      req_new.wdata = {2{fifo_head_data[31:0]}};
      if (job_write_q) begin
        req_new.be = agen_addr[2] ? 8'hf0 : 8'h0f;
      end
    end
    req_new.amo = TcdmAmoNone;
    req_new.hart = hart_idx_i;
    req_new_meta.read = !job_write_q;
    req_new_meta.half = agen_addr[2];
    req_new_meta.rep = job_rep_q;
    req_new_meta.bad = addr_bad;
    req_new_meta.drop = 1'b0;
  end

  assign req_valid_d = req_load || (req_valid_q && !req_gnt);
  assign req_write_d = req_load ? job_write_q : req_q.we;
  assign req_bad_d = req_load ? addr_bad : req_meta_q.bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_req_ctrl
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_meta_q <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      if (req_load) begin
        req_meta_q <= req_new_meta;
      end else if (flush_i) begin
        // A presented request stays until granted; its response is dropped.
        req_meta_q.drop <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_data
    if (req_load) begin
      req_q <= req_new;
    end
  end

  assign tcdm_req_valid_o = req_valid_q && !req_meta_q.bad;
  assign tcdm_req_o = req_q;

  // Grant record: stage 0 the cycle after the grant, stage 1 the response cycle.
  always_comb begin : proc_stage_next
    stage_d[0].valid = req_gnt;
    stage_d[0].meta = req_meta_q;
    stage_d[1] = stage_q[0];
    if (flush_i) begin
      stage_d[0].meta.drop = 1'b1;
      stage_d[1].meta.drop = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_regs
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // -------------------------------------------------------------------------------------
  // Responses and the FIFO.
  // -------------------------------------------------------------------------------------
  assign rsp_data = (!Flen64 && stage_q[1].meta.half) ? {32'h0, tcdm_rsp_i.rdata[63:32]} :
                    (!Flen64) ? {32'h0, tcdm_rsp_i.rdata[31:0]} : tcdm_rsp_i.rdata;
  assign rsp_read_push = stage_q[1].valid && stage_q[1].meta.read && !stage_q[1].meta.drop &&
                         !flush_i;
  assign rsp_write_err = stage_q[1].valid && !stage_q[1].meta.read && !stage_q[1].meta.drop &&
                         !stage_q[1].meta.bad && tcdm_rsp_i.err;

  assign fifo_push = rsp_read_push || (wr_push_i && !flush_i);
  assign fifo_push_data = rsp_read_push ? (stage_q[1].meta.bad ? 64'h0 : rsp_data) : wr_data_i;
  assign fifo_push_err = rsp_read_push && (stage_q[1].meta.bad || tcdm_rsp_i.err);
  assign rd_last_rep = (rep_cnt_q == fifo_head_rep);
  assign fifo_pop = (rd_pop_i && rd_last_rep && !mode_wr_q) || (req_load && job_write_q);

  nj_stream_fifo #(
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (fifo_push),
      .push_data_i (fifo_push_data),
      .push_err_i  (fifo_push_err),
      .push_rep_i  (rsp_read_push ? stage_q[1].meta.rep : 8'h0),
      .pop_i       (fifo_pop),
      .head_data_o (fifo_head_data),
      .head_err_o  (fifo_head_err),
      .head_rep_o  (fifo_head_rep),
      .count_o     (fifo_count),
      .count_next_o(fifo_count_d)
  );

  // Write reservations and the FIFO direction.
  always_comb begin : proc_wr_next
    wr_resv_d = wr_resv_q + CntWidth'(wr_reserve_i) - CntWidth'(wr_push_i);
    if (flush_i) wr_resv_d = '0;
    mode_wr_d = (wr_resv_d != '0) || ((mode_wr_q || wr_push_i) && (fifo_count_d != '0));
    rd_used_d = (CntWidth + 1)'(req_valid_d && !req_write_d) +
                (CntWidth + 1)'(stage_d[0].valid && stage_d[0].meta.read) +
                (CntWidth + 1)'(stage_d[1].valid && stage_d[1].meta.read) +
                (mode_wr_d ? '0 : (CntWidth + 1)'(fifo_count_d));
  end

  assign busy = agen_valid || req_valid_q || stage_q[0].valid || stage_q[1].valid;
  assign busy_d = (agen_valid && !agen_stop && !(req_load && agen_last)) || agen_load ||
                  req_valid_d || stage_d[0].valid || stage_d[1].valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state_regs
    if (!rst_ni) begin
      rep_cnt_q <= '0;
      wr_resv_q <= '0;
      mode_wr_q <= 1'b0;
      rd_valid_q <= 1'b0;
      wr_ready_q <= 1'b1;
      drained_q <= 1'b1;
      wr_err_q <= 1'b0;
      error_q <= 1'b0;
      done_q <= 1'b0;
      flushed_q <= 1'b0;
      busy_q <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      if (flush_i || (rd_pop_i && rd_last_rep)) begin
        rep_cnt_q <= '0;
      end else if (rd_pop_i) begin
        rep_cnt_q <= rep_cnt_q + 8'd1;
      end
      wr_resv_q <= wr_resv_d;
      mode_wr_q <= mode_wr_d;
      rd_valid_q <= (fifo_count_d != '0) && !mode_wr_d;
      wr_ready_q <= (rd_used_d == '0) &&
                    ((CntWidth + 1)'(fifo_count_d) + (CntWidth + 1)'(wr_resv_d) <
                     (CntWidth + 1)'(Depth));
      // Elements of a write job that failed the address check access nothing and do not
      // hold the drained state.
      drained_q <= !mode_wr_d && !(req_valid_d && req_write_d && !req_bad_d) &&
                   !(stage_d[0].valid && !stage_d[0].meta.read && !stage_d[0].meta.bad) &&
                   !(stage_d[1].valid && !stage_d[1].meta.read && !stage_d[1].meta.bad);
      wr_err_q <= rsp_write_err;
      if (acc_write && (scfg_req_i.reg_idx == RegStatus) && scfg_req_i.wdata[3]) begin
        error_q <= 1'b0;
      end
      if ((req_load && addr_bad) || rsp_write_err || (rd_pop_i && fifo_head_err)) begin
        error_q <= 1'b1;
      end
      busy_q <= busy_d;
      if (launch) begin
        done_q <= 1'b0;
        flushed_q <= 1'b0;
      end else begin
        if (flush_i) flushed_q <= 1'b1;
        if (busy && !busy_d && !shadow_valid_q && !flushed_q && !flush_i) done_q <= 1'b1;
      end
      ready_q <= !shadow_valid_d;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o = fifo_head_data;
  assign rd_err_o = fifo_head_err;
  assign wr_ready_o = wr_ready_q;
  assign drained_o = drained_q;
  assign wr_err_o = wr_err_q;
  assign active_o = busy || shadow_valid_q || (fifo_count != '0) || (wr_resv_q != '0) ||
                    rsp_valid_q || wr_err_q || !ready_q;

endmodule
