// nj_dma_pkg: types and constants of the DMA engine.
//
// The width-independent AXI4 channel fields of the DMA manager (AW/AR, B), the descriptor
// held in the queue, the row and burst records that pass between the back-end stages, the
// failure causes and the offsets the front end decodes itself. Width-dependent fields (W
// data and strobes, R data) are vectors of Cfg.DmaDataWidth bits in the modules that carry
// them. The register map is in nj_dma_regs.rdl; the DMA chapter describes the semantics.
package nj_dma_pkg;

  localparam int unsigned DmaIdWidth = 4;  // AXI ID width of the DMA manager
  localparam int unsigned SeqWidth = 16;  // transfer sequence number
  localparam int unsigned TagWidth = 4;  // sequence number bits indexing the ID tables
  localparam int unsigned NumTags = 1 << TagWidth;
  localparam int unsigned MaxSets = 9;  // staging sets: eight harts, then the host
  localparam int unsigned SetWidth = 4;
  localparam int unsigned RepsWidth = 16;
  localparam int unsigned MaxQueueDepth = 8;  // fits the 16-entry ID tables twice

  // addr[19:12] of the DMA window in the cluster window.
  localparam logic [7:0] DmaWindowSel = 8'h81;
  // Staging sets: set s at 0x40*s (the host's is set 8); LAUNCH at LaunchOffset inside a set.
  localparam logic [5:0] LaunchOffset = 6'h30;
  localparam logic [11:0] SetsEnd = 12'h240;

  typedef logic [SeqWidth-1:0] nj_dma_seq_t;
  typedef logic [TagWidth-1:0] nj_dma_tag_t;
  typedef logic [SetWidth-1:0] nj_dma_set_t;

  // Failure causes (XFER_STATUS.cause, error ID bits [27:24]).
  typedef enum logic [3:0] {
    CauseNone      = 4'd0,
    CauseZeroLen   = 4'd1,
    CauseNotTcdm   = 4'd2,
    CauseSides     = 4'd3,
    CauseRegion    = 4'd4,
    CauseRSlverr   = 4'd5,
    CauseRDecerr   = 4'd6,
    CauseBSlverr   = 4'd7,
    CauseBDecerr   = 4'd8,
    CauseTcdmEcc   = 4'd9,
    CauseAbort     = 4'd10
  } nj_dma_cause_e;

  // XFER_STATUS.state encodings.
  typedef enum logic [1:0] {
    XferUnused  = 2'd0,
    XferPending = 2'd1,
    XferDone    = 2'd2,
    XferFailed  = 2'd3
  } nj_dma_xfer_state_e;

  // AXI4 address channel (AW and AR) of the DMA manager.
  typedef struct packed {
    logic [DmaIdWidth-1:0] id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    nj_pkg::nj_axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } nj_dma_ax_t;

  typedef struct packed {
    logic [DmaIdWidth-1:0] id;
    nj_pkg::nj_axi_resp_e resp;
  } nj_dma_b_t;

  // Staging registers of one set, as the register block holds them.
  typedef struct packed {
    logic [31:0] src;
    logic [31:0] dst;
    logic [31:0] len;
    logic [RepsWidth-1:0] reps1;
    logic [31:0] src_stride1;
    logic [31:0] dst_stride1;
    logic [RepsWidth-1:0] reps2;
    logic [31:0] src_stride2;
    logic [31:0] dst_stride2;
  } nj_dma_stage_t;

  // A checked descriptor in the queue.
  typedef struct packed {
    nj_dma_seq_t seq;
    nj_dma_set_t set;
    logic to_tcdm;  // 1: AXI to TCDM, 0: TCDM to AXI
    nj_dma_stage_t stage;
  } nj_dma_desc_t;

  // One row (contiguous on both sides) or the end token of a transfer.
  typedef struct packed {
    logic end_xfer;  // end token: no bytes, marks the end of the transfer
    nj_dma_seq_t seq;
    logic to_tcdm;
    logic [31:0] src;
    logic [31:0] dst;
    logic [31:0] len;
  } nj_dma_row_t;

  // One AXI burst of a row (beat-aligned address), or an end marker.
  typedef struct packed {
    logic end_xfer;
    nj_dma_seq_t seq;
    logic [31:0] addr;
    logic [7:0] len;  // beats - 1
  } nj_dma_burst_t;

  // An entry of the completion-order FIFO.
  typedef struct packed {
    nj_dma_seq_t seq;
    nj_dma_set_t set;
    logic to_tcdm;
  } nj_dma_cpl_t;

  // A failure report of a back-end stage.
  typedef struct packed {
    logic valid;
    nj_dma_tag_t tag;
    nj_dma_cause_e cause;
  } nj_dma_err_t;

endpackage
