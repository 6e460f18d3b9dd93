// nj_ctrl_hart_regs: storage of the per-hart register arrays of the control block.
//
// EOC, MSIP, MTIMECMP and PERF_CORE are external arrays of the generated register block with
// eight entries; this module holds the storage of the Cfg.NumHarts entries that exist and
// answers every access in its request cycle (wr_ack and rd_ack with the request, read data
// from registers), so the block's timing is that of internal registers. Entries of absent
// harts hold nothing: they ignore writes and read their reset values (EOC and MSIP zero,
// MTIMECMP all ones, counters zero). A write with no byte enable set changes nothing and is
// not an EOC write. PERF_CORE holds the snapshot shadows of the live counters, loaded from
// core_count_i in the cycle of perf_snapshot_i; writes to them are ignored.
module nj_ctrl_hart_regs #(
    parameter int unsigned NumHarts = 2,
    localparam int unsigned MapHarts = nj_ctrl_pkg::MapHarts,
    localparam int unsigned NumCounters = nj_ctrl_pkg::NumCoreCounters
) (
    input logic clk_i,
    input logic rst_ni,

    // Register block requests and answers of the external arrays
    input  nj_ctrl_regs_pkg::nj_ctrl_regs__EOCx__out_t       eoc_req_i     [MapHarts],
    output nj_ctrl_regs_pkg::nj_ctrl_regs__EOCx__in_t        eoc_rsp_o     [MapHarts],
    input  nj_ctrl_regs_pkg::nj_ctrl_regs__MSIPx__out_t      msip_req_i    [MapHarts],
    output nj_ctrl_regs_pkg::nj_ctrl_regs__MSIPx__in_t       msip_rsp_o    [MapHarts],
    input  nj_ctrl_regs_pkg::nj_ctrl_regs__MTIMECMPx__out_t  mtimecmp_req_i[MapHarts],
    output nj_ctrl_regs_pkg::nj_ctrl_regs__MTIMECMPx__in_t   mtimecmp_rsp_o[MapHarts],
    input  nj_ctrl_regs_pkg::nj_ctrl_regs__PERF_COREx__out_t perf_req_i    [MapHarts],
    output nj_ctrl_regs_pkg::nj_ctrl_regs__PERF_COREx__in_t  perf_rsp_o    [MapHarts],

    // Wrapper state
    input  logic [NumHarts-1:0]                        done_i,           // EOC done bits
    input  logic                                       perf_snapshot_i,  // PERF_CTRL.snapshot
    input  logic [NumHarts-1:0][NumCounters-1:0][63:0] core_count_i,     // live counters
    output logic [NumHarts-1:0]                        eoc_write_o,      // EOC[h] written
    output logic [NumHarts-1:0]                        msip_o,
    output logic [NumHarts-1:0][63:0]                  mtimecmp_o
);

  if (NumHarts < 1 || NumHarts > MapHarts) begin : gen_check_num_harts
    $error("nj_ctrl_hart_regs: NumHarts must be 1 to 8");
  end
  if (NumCounters != 8) begin : gen_check_counters
    $error("nj_ctrl_hart_regs: PERF_CORE has room for exactly eight counters");
  end

  for (genvar h = 0; h < MapHarts; h++) begin : gen_hart
    logic eoc_wr;
    logic eoc_rd;
    logic msip_wr;
    logic msip_rd;
    logic mtimecmp_wr;
    logic mtimecmp_rd;
    logic perf_rd;
    logic perf_wr;

    assign eoc_wr = eoc_req_i[h].req && eoc_req_i[h].req_is_wr;
    assign eoc_rd = eoc_req_i[h].req && !eoc_req_i[h].req_is_wr;
    assign msip_wr = msip_req_i[h].req && msip_req_i[h].req_is_wr;
    assign msip_rd = msip_req_i[h].req && !msip_req_i[h].req_is_wr;
    assign mtimecmp_wr = mtimecmp_req_i[h].req && mtimecmp_req_i[h].req_is_wr;
    assign mtimecmp_rd = mtimecmp_req_i[h].req && !mtimecmp_req_i[h].req_is_wr;
    assign perf_wr = perf_req_i[h].req && perf_req_i[h].req_is_wr;
    assign perf_rd = perf_req_i[h].req && !perf_req_i[h].req_is_wr;

    assign eoc_rsp_o[h].wr_ack = eoc_wr;
    assign eoc_rsp_o[h].rd_ack = eoc_rd;
    assign msip_rsp_o[h].wr_ack = msip_wr;
    assign msip_rsp_o[h].rd_ack = msip_rd;
    assign mtimecmp_rsp_o[h].wr_ack = mtimecmp_wr;
    assign mtimecmp_rsp_o[h].rd_ack = mtimecmp_rd;
    assign perf_rsp_o[h].wr_ack = perf_wr;
    assign perf_rsp_o[h].rd_ack = perf_rd;

    if (h < NumHarts) begin : gen_present
      logic [30:0] eoc_code_q;
      logic msip_q;
      logic [63:0] mtimecmp_q;
      logic [63:0] mtimecmp_biten;
      logic [63:0] mtimecmp_wdata;
      logic [NumCounters-1:0][63:0] shadow_q;
      logic [63:0] shadow_sel;

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_eoc_code
        if (!rst_ni) begin
          eoc_code_q <= '0;
        end else if (eoc_wr) begin
          eoc_code_q <= (eoc_code_q & ~eoc_req_i[h].wr_biten.code) |
              (eoc_req_i[h].wr_data.code & eoc_req_i[h].wr_biten.code);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_msip
        if (!rst_ni) begin
          msip_q <= 1'b0;
        end else if (msip_wr && msip_req_i[h].wr_biten.msip) begin
          msip_q <= msip_req_i[h].wr_data.msip;
        end
      end

      // addr[2] selects the high half of the 64-bit comparand.
      always_comb begin : proc_mtimecmp_write
        if (mtimecmp_req_i[h].addr[2]) begin
          mtimecmp_biten = {mtimecmp_req_i[h].wr_biten, 32'h0};
          mtimecmp_wdata = {mtimecmp_req_i[h].wr_data, 32'h0};
        end else begin
          mtimecmp_biten = {32'h0, mtimecmp_req_i[h].wr_biten};
          mtimecmp_wdata = {32'h0, mtimecmp_req_i[h].wr_data};
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mtimecmp
        if (!rst_ni) begin
          mtimecmp_q <= '1;
        end else if (mtimecmp_wr) begin
          mtimecmp_q <= (mtimecmp_q & ~mtimecmp_biten) | (mtimecmp_wdata & mtimecmp_biten);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_shadow
        if (!rst_ni) begin
          shadow_q <= '0;
        end else if (perf_snapshot_i) begin
          shadow_q <= core_count_i[h];
        end
      end

      // addr[5:3] selects the counter, addr[2] its half.
      assign shadow_sel = shadow_q[perf_req_i[h].addr[5:3]];

      assign eoc_write_o[h] = eoc_wr && (eoc_req_i[h].wr_biten != '0);
      assign eoc_rsp_o[h].rd_data.code = eoc_code_q;
      assign eoc_rsp_o[h].rd_data.done = done_i[h];
      assign msip_rsp_o[h].rd_data.msip = msip_q;
      assign msip_rsp_o[h].rd_data._reserved_31_1 = '0;
      assign mtimecmp_rsp_o[h].rd_data = mtimecmp_req_i[h].addr[2] ? mtimecmp_q[63:32] :
          mtimecmp_q[31:0];
      assign perf_rsp_o[h].rd_data = perf_req_i[h].addr[2] ? shadow_sel[63:32] :
          shadow_sel[31:0];
      assign msip_o[h] = msip_q;
      assign mtimecmp_o[h] = mtimecmp_q;

      // Write data of the read-only shadows, and the other fields' strobes, have no use.
      logic unused_write;
      assign unused_write = ^{perf_req_i[h].wr_data, perf_req_i[h].wr_biten,
                              eoc_req_i[h].wr_data._reserved_31_31, msip_req_i[h].wr_data._reserved_31_1,
                              msip_req_i[h].wr_biten._reserved_31_1};
    end else begin : gen_absent
      assign eoc_rsp_o[h].rd_data = '0;
      assign msip_rsp_o[h].rd_data = '0;
      assign mtimecmp_rsp_o[h].rd_data = '1;
      assign perf_rsp_o[h].rd_data = '0;

      logic unused_absent;
      assign unused_absent = ^{eoc_req_i[h].wr_data, eoc_req_i[h].wr_biten,
                               msip_req_i[h].wr_data, msip_req_i[h].wr_biten,
                               mtimecmp_req_i[h].addr, mtimecmp_req_i[h].wr_data,
                               mtimecmp_req_i[h].wr_biten, perf_req_i[h].addr,
                               perf_req_i[h].wr_data, perf_req_i[h].wr_biten};
    end
  end

endmodule
