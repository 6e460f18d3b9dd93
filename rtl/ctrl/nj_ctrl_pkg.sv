// nj_ctrl_pkg: types and constants of the control block.
//
// The cluster-event input of nj_ctrl, the register access that the host port and the hart
// ports present to the arbiter in front of the generated register block, and the offsets the
// wrapper decodes itself. The register map is in nj_ctrl_regs.rdl.
package nj_ctrl_pkg;

  localparam int unsigned RegAddrWidth = 12;  // byte offset inside the 4 KiB window
  localparam int unsigned RegDataWidth = 32;
  localparam int unsigned RegBeWidth = RegDataWidth / 8;
  localparam int unsigned MapHarts = 8;  // per-hart entries in the register map
  localparam int unsigned EvtCountWidth = 8;  // events of one kind per cycle, 0 to 255

  // addr[19:12] of the control window in the cluster window (hart ports decode it).
  localparam logic [7:0] CtrlWindowSel = 8'h80;
  // Offset of the BARRIER register: a hart's read of it waits in the wrapper.
  localparam logic [RegAddrWidth-1:0] BarrierOffset = 12'h208;

  // Per-hart register arrays of the map, the ones that software can write.
  localparam logic [RegAddrWidth-1:0] EocOffset = 12'h080;  // EOC[h] at +4*h
  localparam logic [RegAddrWidth-1:0] MsipOffset = 12'h100;  // MSIP[h] at +4*h
  localparam logic [RegAddrWidth-1:0] MtimecmpOffset = 12'h180;  // MTIMECMP[h] at +8*h

  // Returns 1 when word_addr (byte offset bits [11:2]) is an entry of a per-hart writable
  // array for a hart index at or above num_harts. Writes to such entries are dropped, so they
  // read their reset values in every configuration.
  function automatic logic absent_hart_entry(logic [RegAddrWidth-1:2] word_addr,
                                             int unsigned num_harts);
    logic [2:0] index;
    logic in_array;
    in_array = 1'b1;
    index = word_addr[4:2];
    if (word_addr[RegAddrWidth-1:5] == EocOffset[RegAddrWidth-1:5]) begin
      index = word_addr[4:2];
    end else if (word_addr[RegAddrWidth-1:5] == MsipOffset[RegAddrWidth-1:5]) begin
      index = word_addr[4:2];
    end else if (word_addr[RegAddrWidth-1:6] == MtimecmpOffset[RegAddrWidth-1:6]) begin
      index = word_addr[5:3];
    end else begin
      in_array = 1'b0;
    end
    return in_array && (32'(index) >= num_harts);
  endfunction

  // Host interrupt events, bit positions in IRQ_STATUS, IRQ_ENABLE and IRQ_CLEAR.
  localparam int unsigned IrqEoc = 0;
  localparam int unsigned IrqDma = 1;
  localparam int unsigned IrqErr = 2;
  localparam int unsigned NumIrqs = 3;

  // Performance counters, in register-map order (offset inside PERF_CORE or PERF_CLUSTER
  // divided by 8).
  localparam int unsigned NumCoreCounters = 8;  // cycles, instret, FPU busy, stream stall,
                                                // bank conflict, L0 miss, offload stall, gated
  localparam int unsigned NumClusterCounters = 7;  // DMA read beats, DMA write beats, DMA busy,
                                                   // ECC corrected, ECC uncorrectable,
                                                   // Q-channel deny, L1 miss

  // Cluster events of one cycle; an absent unit drives zero. The TCDM's ECC events come
  // separately (nj_pkg::nj_tcdm_ecc_evt_t).
  typedef struct packed {
    logic [EvtCountWidth-1:0] dma_rd_beats;  // DMA read data beats this cycle
    logic [EvtCountWidth-1:0] dma_wr_beats;  // DMA write data beats this cycle
    logic dma_busy;  // the DMA has a transfer queued or running
    logic qch_deny;  // the Q-channel denied a quiesce request
    logic l1_miss;  // the shared L1 instruction cache missed
    logic dma_done;  // a DMA transfer completed (host interrupt source)
    logic dma_err;  // a DMA transfer failed (host interrupt source)
  } nj_ctrl_evt_t;

  // One 32-bit register access from a requester (host port or hart port).
  typedef struct packed {
    logic [RegAddrWidth-1:0] addr;  // byte offset, bits [1:0] zero
    logic we;
    logic [RegDataWidth-1:0] wdata;
    logic [RegBeWidth-1:0] be;  // byte enables of a write
  } nj_ctrl_reg_req_t;

  typedef struct packed {
    logic [RegDataWidth-1:0] rdata;
    logic err;  // unmapped offset
  } nj_ctrl_reg_rsp_t;

endpackage
