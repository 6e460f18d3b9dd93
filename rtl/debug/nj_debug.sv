// nj_debug: debug module of the cluster ("RISC-V External Debug Support" subset, debug
// chapter): DMI from the SoC domain through nj_debug_dmi, run control (nj_debug_ctrl),
// abstract commands (nj_debug_abstract), per-hart request and response ports.
//
// The module and its DMI crossing are reset by the power-on resets only; ndmreset_o (a
// register) resets the rest of the cluster. A DMI request is answered in the cycle it is
// presented on the cluster side (register reads are combinational from registers; writes
// take effect at the end of that cycle). Every per-hart output is a register (levels into
// the gated cores). dmi_pending_o (cluster domain) and soc_dmi_pending_o (SoC domain) are
// registers for the power controller. sys_rst_held_i (a register of the cluster's reset
// tree: the system reset after ndmreset is requested or held) is part of ndmresetpending.
module nj_debug #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    // cluster clock and power-on reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // SoC clock and power-on reset, DMI
    input  logic                                 soc_clk_i,
    input  logic                                 soc_rst_ni,
    input  logic                                 dmi_req_valid_i,
    output logic                                 dmi_req_ready_o,
    input  nj_debug_pkg::nj_dmi_req_t            dmi_req_i,
    output logic                                 dmi_rsp_valid_o,
    input  logic                                 dmi_rsp_ready_i,
    output nj_debug_pkg::nj_dmi_rsp_t            dmi_rsp_o,
    output logic                                 soc_dmi_pending_o,
    // harts
    output nj_pkg::nj_dbg_req_t   [NumHarts-1:0] dbg_req_o,
    input  nj_pkg::nj_dbg_rsp_t   [NumHarts-1:0] dbg_rsp_i,
    // cluster reset request, its held release, and power controller
    input  logic                                 sys_rst_held_i,
    output logic                                 ndmreset_o,
    output logic                                 dmi_pending_o
);

  import nj_debug_pkg::*;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_debug: invalid configuration");
  end

  logic                           dm_req_valid;
  nj_dmi_req_t                    dm_req;
  logic                           dm_ready;
  nj_dmi_rsp_t                    dm_rsp;
  logic                           acc_valid;
  logic                           acc_write;
  logic                           dmactive;
  logic [HartSelLen-1:0]          hartsel;
  logic                           sel_exists;
  logic [NumHarts-1:0]            halted;
  logic [NumHarts-1:0]            haltreq;
  logic [NumHarts-1:0]            resumereq;
  logic [NumHarts-1:0]            cmd_ack;
  logic [NumHarts-1:0]            cmd_err;
  logic [NumHarts-1:0][63:0]      cmd_rdata;
  logic [NumHarts-1:0]            cmd_valid;
  nj_pkg::nj_dbg_reg_kind_e       cmd_kind;
  logic                           cmd_write;
  logic                           cmd_wide;
  logic [11:0]                    cmd_regno;
  logic [63:0]                    cmd_wdata;
  logic                           busy;
  logic [31:0]                    dmcontrol;
  logic [31:0]                    dmstatus;
  logic [31:0]                    haltsum0;
  logic [31:0]                    abstractcs;
  logic [31:0]                    data0;
  logic [31:0]                    data1;
  logic [31:0]                    rdata;
  logic                           pending_q;

  nj_debug_dmi u_dmi (
      .soc_clk_i      (soc_clk_i),
      .soc_rst_ni     (soc_rst_ni),
      .soc_req_valid_i(dmi_req_valid_i),
      .soc_req_ready_o(dmi_req_ready_o),
      .soc_req_i      (dmi_req_i),
      .soc_rsp_valid_o(dmi_rsp_valid_o),
      .soc_rsp_ready_i(dmi_rsp_ready_i),
      .soc_rsp_o      (dmi_rsp_o),
      .soc_pending_o  (soc_dmi_pending_o),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dm_req_valid_o (dm_req_valid),
      .dm_req_o       (dm_req),
      .dm_req_ready_o (dm_ready),
      .dm_rsp_i       (dm_rsp)
  );

  // One register access per presented request (no operation for op 0 and 3).
  assign acc_valid = dm_req_valid && dm_ready &&
      ((dm_req.op == DmiOpRead) || (dm_req.op == DmiOpWrite));
  assign acc_write = (dm_req.op == DmiOpWrite);

  always_comb begin : proc_hart_status
    for (int unsigned h = 0; h < NumHarts; h++) begin
      halted[h] = dbg_rsp_i[h].halted;
      cmd_ack[h] = dbg_rsp_i[h].cmd_ack;
      cmd_err[h] = dbg_rsp_i[h].cmd_err;
      cmd_rdata[h] = dbg_rsp_i[h].cmd_rdata;
    end
  end

  nj_debug_ctrl #(
      .NumHarts(NumHarts)
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_i        (acc_valid && acc_write && (dm_req.addr == DmDmcontrol)),
      .wdata_i     (dm_req.data),
      .busy_i      (busy),
      .halted_i    (halted),
      .rst_held_i  (sys_rst_held_i),
      .dmactive_o  (dmactive),
      .ndmreset_o  (ndmreset_o),
      .hartsel_o   (hartsel),
      .sel_exists_o(sel_exists),
      .haltreq_o   (haltreq),
      .resumereq_o (resumereq),
      .dmcontrol_o (dmcontrol),
      .dmstatus_o  (dmstatus),
      .haltsum0_o  (haltsum0)
  );

  nj_debug_abstract #(
      .NumHarts(NumHarts),
      .Flen    (Cfg.Flen)
  ) u_abstract (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dmactive_i  (dmactive),
      .hartsel_i   (hartsel),
      .sel_exists_i(sel_exists),
      .acc_valid_i (acc_valid),
      .acc_write_i (acc_write),
      .acc_addr_i  (dm_req.addr),
      .acc_wdata_i (dm_req.data),
      .halted_i    (halted),
      .cmd_ack_i   (cmd_ack),
      .cmd_err_i   (cmd_err),
      .cmd_rdata_i (cmd_rdata),
      .cmd_valid_o (cmd_valid),
      .cmd_kind_o  (cmd_kind),
      .cmd_write_o (cmd_write),
      .cmd_wide_o  (cmd_wide),
      .cmd_regno_o (cmd_regno),
      .cmd_wdata_o (cmd_wdata),
      .busy_o      (busy),
      .abstractcs_o(abstractcs),
      .data0_o     (data0),
      .data1_o     (data1)
  );

  // ---------------------------------------------------------------------------------------
  // Read mux and response
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_read_mux
    unique case (dm_req.addr)
      DmData0: rdata = data0;
      DmData1: rdata = data1;
      DmDmcontrol: rdata = dmcontrol;
      DmDmstatus: rdata = dmstatus;
      DmHartinfo: rdata = HartinfoValue;
      DmAbstractcs: rdata = abstractcs;
      DmHaltsum0: rdata = haltsum0;
      default: rdata = '0;
    endcase
  end

  assign dm_rsp.data = (dm_req.op == DmiOpRead) ? rdata : '0;
  assign dm_rsp.resp = 2'b00;

  // ---------------------------------------------------------------------------------------
  // Per-hart requests (registers of the submodules) and the pending indication
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_hart_req
    for (int unsigned h = 0; h < NumHarts; h++) begin
      dbg_req_o[h].haltreq = haltreq[h];
      dbg_req_o[h].resumereq = resumereq[h];
      dbg_req_o[h].cmd_valid = cmd_valid[h];
      dbg_req_o[h].cmd_kind = cmd_kind;
      dbg_req_o[h].cmd_write = cmd_write;
      dbg_req_o[h].cmd_wide = cmd_wide;
      dbg_req_o[h].cmd_regno = cmd_regno;
      dbg_req_o[h].cmd_wdata = cmd_wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pending
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= dm_req_valid || busy;
    end
  end

  assign dmi_pending_o = pending_q;

endmodule
