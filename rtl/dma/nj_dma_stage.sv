// nj_dma_stage: the DMA engine's staging sets, the external STAGE region of the register
// block nj_dma_regs.
//
// The map keeps nine sets of 0x40 bytes (set h at 0x40*h for harts 0 to 7, set 8 for the
// host) in every configuration; storage exists only for the sets of the configuration's
// harts and the host (Cfg.NumHarts + 1). A set that the configuration lacks holds nothing:
// its registers read 0 and ignore writes, and since its LEN and repetition counts read 0 a
// launch from it is refused as zero length (the launch unit sees a zero descriptor).
// Per present set: the descriptor words, IRQ_ENABLE, the sticky IRQ_STATUS events (a
// completion of a transfer launched from the set; an event wins over an IRQ_CLEAR write in
// the same cycle), LAST_ID (written at each launch read of the set) and, for hart sets, the
// registered hart interrupt level. Reads of LAUNCH never reach this block (the front end
// routes them to the launch unit); writes of read-only registers are ignored.
// Handshake: every access of the external region is acknowledged in its request cycle
// (rd_ack or wr_ack with the request); a write takes effect at the end of that cycle.
module nj_dma_stage #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // external region of the register block, one per set of the map
    input  nj_dma_regs_pkg::nj_dma_regs__STAGEx__out_t         ext_req_i[nj_dma_pkg::MaxSets],
    output nj_dma_regs_pkg::nj_dma_regs__STAGEx__in_t          ext_rsp_o[nj_dma_pkg::MaxSets],
    // staging registers to the launch unit (zero for absent sets)
    output nj_dma_pkg::nj_dma_stage_t [nj_dma_pkg::MaxSets-1:0] stage_o,
    // launch result of a set (LAST_ID)
    input  logic                                               last_id_we_i,
    input  nj_dma_pkg::nj_dma_set_t                            last_id_set_i,
    input  logic                      [                  31:0] last_id_i,
    // completion of a transfer launched from a set
    input  logic                                               done_valid_i,
    input  nj_dma_pkg::nj_dma_set_t                            done_set_i,
    input  logic                                               done_failed_i,
    // per-hart DMA interrupt levels (registers)
    output logic                      [        NumHarts-1:0]   hart_irq_o
);

  import nj_dma_pkg::*;

  localparam int unsigned HostSet = MaxSets - 1;
  localparam int unsigned WordSelWidth = 4;  // 32-bit words of a set's external region

  // Word index of each register inside a set (offset / 4).
  localparam logic [WordSelWidth-1:0] WordSrc = 4'd0;
  localparam logic [WordSelWidth-1:0] WordDst = 4'd1;
  localparam logic [WordSelWidth-1:0] WordLen = 4'd2;
  localparam logic [WordSelWidth-1:0] WordReps1 = 4'd3;
  localparam logic [WordSelWidth-1:0] WordSrcStride1 = 4'd4;
  localparam logic [WordSelWidth-1:0] WordDstStride1 = 4'd5;
  localparam logic [WordSelWidth-1:0] WordReps2 = 4'd6;
  localparam logic [WordSelWidth-1:0] WordSrcStride2 = 4'd7;
  localparam logic [WordSelWidth-1:0] WordDstStride2 = 4'd8;
  localparam logic [WordSelWidth-1:0] WordIrqEnable = 4'd9;
  localparam logic [WordSelWidth-1:0] WordIrqStatus = 4'd10;
  localparam logic [WordSelWidth-1:0] WordIrqClear = 4'd11;
  localparam logic [WordSelWidth-1:0] WordLastId = 4'd13;

  localparam int unsigned IrqBits = 2;  // done (0), err (1)

  if ((NumHarts < 1) || (NumHarts > HostSet)) begin : gen_harts_check
    $error("nj_dma_stage: the register map has staging sets for 1 to 8 harts");
  end

  for (genvar s = 0; s < MaxSets; s++) begin : gen_set
    logic                    access_wr;
    logic [WordSelWidth-1:0] word;
    logic [            31:0] biten;
    logic [            31:0] wdata;

    assign access_wr = ext_req_i[s].req && ext_req_i[s].req_is_wr;
    assign word = ext_req_i[s].addr[2+:WordSelWidth];
    assign biten = ext_req_i[s].wr_biten;
    assign wdata = ext_req_i[s].wr_data;

    // The register block waits for the acknowledge; every access is answered at once.
    assign ext_rsp_o[s].rd_ack = ext_req_i[s].req && !ext_req_i[s].req_is_wr;
    assign ext_rsp_o[s].wr_ack = access_wr;

    if ((s < NumHarts) || (s == HostSet)) begin : gen_present
      nj_dma_stage_t          stage_q;
      logic          [IrqBits-1:0] irq_enable_q;
      logic          [IrqBits-1:0] irq_status_q;
      logic          [  31:0] last_id_q;
      logic          [IrqBits-1:0] irq_event;
      logic          [IrqBits-1:0] irq_clear;

      // Software writes of the descriptor words (bit enables as the register block applies
      // them to its own fields).
      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_reg
        if (!rst_ni) begin
          stage_q       <= '0;
          stage_q.reps1 <= RepsWidth'(1);
          stage_q.reps2 <= RepsWidth'(1);
          irq_enable_q  <= '0;
        end else if (access_wr) begin
          unique case (word)
            WordSrc: stage_q.src <= (stage_q.src & ~biten) | (wdata & biten);
            WordDst: stage_q.dst <= (stage_q.dst & ~biten) | (wdata & biten);
            WordLen: stage_q.len <= (stage_q.len & ~biten) | (wdata & biten);
            WordReps1: begin
              stage_q.reps1 <= (stage_q.reps1 & ~biten[RepsWidth-1:0]) |
                               (wdata[RepsWidth-1:0] & biten[RepsWidth-1:0]);
            end
            WordSrcStride1: begin
              stage_q.src_stride1 <= (stage_q.src_stride1 & ~biten) | (wdata & biten);
            end
            WordDstStride1: begin
              stage_q.dst_stride1 <= (stage_q.dst_stride1 & ~biten) | (wdata & biten);
            end
            WordReps2: begin
              stage_q.reps2 <= (stage_q.reps2 & ~biten[RepsWidth-1:0]) |
                               (wdata[RepsWidth-1:0] & biten[RepsWidth-1:0]);
            end
            WordSrcStride2: begin
              stage_q.src_stride2 <= (stage_q.src_stride2 & ~biten) | (wdata & biten);
            end
            WordDstStride2: begin
              stage_q.dst_stride2 <= (stage_q.dst_stride2 & ~biten) | (wdata & biten);
            end
            WordIrqEnable: begin
              irq_enable_q <= (irq_enable_q & ~biten[1:0]) | (wdata[1:0] & biten[1:0]);
            end
            default: begin
            end
          endcase
        end
      end

      // IRQ_STATUS: completion events of this set; IRQ_CLEAR writes 1 to clear.
      assign irq_event[0] = done_valid_i && (done_set_i == SetWidth'(s));
      assign irq_event[1] = irq_event[0] && done_failed_i;
      assign irq_clear = (access_wr && (word == WordIrqClear)) ? (wdata[1:0] & biten[1:0]) :
          '0;

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq_status_reg
        if (!rst_ni) begin
          irq_status_q <= '0;
        end else begin
          irq_status_q <= irq_event | (irq_status_q & ~irq_clear);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : proc_last_id_reg
        if (!rst_ni) begin
          last_id_q <= '0;
        end else if (last_id_we_i && (last_id_set_i == SetWidth'(s))) begin
          last_id_q <= last_id_i;
        end
      end

      always_comb begin : proc_read
        unique case (word)
          WordSrc: ext_rsp_o[s].rd_data = stage_q.src;
          WordDst: ext_rsp_o[s].rd_data = stage_q.dst;
          WordLen: ext_rsp_o[s].rd_data = stage_q.len;
          WordReps1: ext_rsp_o[s].rd_data = 32'(stage_q.reps1);
          WordSrcStride1: ext_rsp_o[s].rd_data = stage_q.src_stride1;
          WordDstStride1: ext_rsp_o[s].rd_data = stage_q.dst_stride1;
          WordReps2: ext_rsp_o[s].rd_data = 32'(stage_q.reps2);
          WordSrcStride2: ext_rsp_o[s].rd_data = stage_q.src_stride2;
          WordDstStride2: ext_rsp_o[s].rd_data = stage_q.dst_stride2;
          WordIrqEnable: ext_rsp_o[s].rd_data = 32'(irq_enable_q);
          WordIrqStatus: ext_rsp_o[s].rd_data = 32'(irq_status_q);
          WordLastId: ext_rsp_o[s].rd_data = last_id_q;
          default: ext_rsp_o[s].rd_data = '0;  // IRQ_CLEAR, LAUNCH
        endcase
      end

      assign stage_o[s] = stage_q;

      if (s < NumHarts) begin : gen_hart_irq
        logic hart_irq_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin : proc_hart_irq_reg
          if (!rst_ni) begin
            hart_irq_q <= 1'b0;
          end else begin
            hart_irq_q <= |(irq_status_q & irq_enable_q);
          end
        end

        assign hart_irq_o[s] = hart_irq_q;
      end
    end else begin : gen_absent
      // No storage: reads return 0, writes are acknowledged and ignored.
      assign ext_rsp_o[s].rd_data = '0;
      assign stage_o[s] = '0;

      logic unused_absent;
      assign unused_absent = ^{word, biten, wdata};
    end
  end

endmodule
