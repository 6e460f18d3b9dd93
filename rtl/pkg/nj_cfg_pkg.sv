// nj_cfg_pkg: configuration parameters of the cluster.
//
// One design, scaled by one configuration record. Every module that scales takes
// `parameter nj_cfg_pkg::nj_cfg_t Cfg` and checks the fields it relies on at elaboration.
// The top level selects a shipped configuration by `CfgSel` (CfgSelEdgeMain,
// CfgSelSensorNode); an integrator may instead pass a record of its own through `Cfg`,
// which `cfg_check` validates.
//
// The record is a packed struct of 32-bit fields so that every tool in the flow accepts it
// as a parameter and as a constant in generate conditions.
package nj_cfg_pkg;

  // Shipped configuration selectors.
  localparam int unsigned CfgSelEdgeMain = 0;
  localparam int unsigned CfgSelSensorNode = 1;

  // Upper limits that fixed-width shared types are sized for.
  localparam int unsigned MaxHarts = 8;
  localparam int unsigned MaxStreams = 4;
  localparam int unsigned MaxStreamDims = 4;
  localparam int unsigned MaxTcdmBytes = 512 * 1024;

  typedef struct packed {
    logic [31:0] NumHarts;  // core complexes, 1 to MaxHarts
    logic [31:0] Flen;  // FP register width: 64 (FP64, FP32, 2xFP32) or 32 (FP32)
    logic [31:0] NumStreams;  // stream units per core complex
    logic [31:0] StreamDims;  // affine dimensions per stream unit
    logic [31:0] StreamFifoDepth;  // read FIFO entries (credits: one more, the input register)
    logic [31:0] StreamWrFifoDepth;  // write slots (cover the issue-to-write latency)
    logic [31:0] StreamIdxSizes;  // supported index sizes, bit s: IDX_SIZE s (8 << s bits)
    logic [31:0] RepBufEntries;  // repetition buffer entries
    logic [31:0] TcdmBytes;  // implemented TCDM size in bytes
    logic [31:0] TcdmBanks;  // word-interleaved banks, power of two
    logic [31:0] TcdmBankWords;  // 64-bit words per bank
    logic [31:0] L1Bytes;  // shared instruction cache size
    logic [31:0] L1Ways;  // shared instruction cache associativity
    logic [31:0] L1MissEntries;  // outstanding L1 refills
    logic [31:0] L0Lines;  // fully associative L0 lines per core
    logic [31:0] DmaDataWidth;  // DMA AXI data width in bits
    logic [31:0] DmaLanes;  // DMA TCDM lanes (64 bits each)
    logic [31:0] DmaMaxReads;  // DMA outstanding read bursts
    logic [31:0] DmaMaxWrites;  // DMA outstanding write bursts
    logic [31:0] DmaQueueDepth;  // DMA descriptor queue entries
    logic [31:0] OffloadDepth;  // FP subsystem input queue entries (core credits)
    logic [31:0] ScoreboardDepth;  // outstanding loads and offloads with integer results
    logic [31:0] ClusterBase;  // byte address of the 1 MiB cluster window
    logic [31:0] BootAddrReset;  // reset value of BOOT_ADDR
  } nj_cfg_t;

  localparam nj_cfg_t NjCfgEdgeMain = '{
      NumHarts: 32'd8,
      Flen: 32'd64,
      NumStreams: 32'd3,
      StreamDims: 32'd4,
      StreamFifoDepth: 32'd4,
      StreamWrFifoDepth: 32'd8,
      StreamIdxSizes: 32'h7,
      RepBufEntries: 32'd16,
      TcdmBytes: 32'd131072,
      TcdmBanks: 32'd32,
      TcdmBankWords: 32'd512,
      L1Bytes: 32'd8192,
      L1Ways: 32'd4,
      L1MissEntries: 32'd4,
      L0Lines: 32'd4,
      DmaDataWidth: 32'd512,
      DmaLanes: 32'd8,
      DmaMaxReads: 32'd16,
      DmaMaxWrites: 32'd8,
      DmaQueueDepth: 32'd8,
      OffloadDepth: 32'd8,
      ScoreboardDepth: 32'd8,
      ClusterBase: 32'h1000_0000,
      BootAddrReset: 32'h1000_0000
  };

  localparam nj_cfg_t NjCfgSensorNode = '{
      NumHarts: 32'd2,
      Flen: 32'd32,
      NumStreams: 32'd2,
      StreamDims: 32'd2,
      StreamFifoDepth: 32'd2,
      StreamWrFifoDepth: 32'd2,
      StreamIdxSizes: 32'h7,
      RepBufEntries: 32'd4,
      TcdmBytes: 32'd32768,
      TcdmBanks: 32'd8,
      TcdmBankWords: 32'd512,
      L1Bytes: 32'd2048,
      L1Ways: 32'd2,
      L1MissEntries: 32'd2,
      L0Lines: 32'd4,
      DmaDataWidth: 32'd128,
      DmaLanes: 32'd2,
      DmaMaxReads: 32'd4,
      DmaMaxWrites: 32'd4,
      DmaQueueDepth: 32'd8,
      OffloadDepth: 32'd8,
      ScoreboardDepth: 32'd8,
      ClusterBase: 32'h1000_0000,
      BootAddrReset: 32'h1000_0000
  };

  // Selects a shipped configuration.
  function automatic nj_cfg_t cfg_select(int unsigned sel);
    if (sel == CfgSelSensorNode) return NjCfgSensorNode;
    return NjCfgEdgeMain;
  endfunction

  function automatic bit is_pow2(logic [31:0] value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Returns 1 when the record describes a buildable cluster. Callers turn a 0 into an
  // elaboration error with $error so that every tool stops on it.
  function automatic bit cfg_check(nj_cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= (cfg.NumHarts >= 1) && (cfg.NumHarts <= MaxHarts);
    ok &= (cfg.Flen == 32) || (cfg.Flen == 64);
    ok &= (cfg.NumStreams >= 1) && (cfg.NumStreams <= MaxStreams);
    ok &= (cfg.StreamDims >= 1) && (cfg.StreamDims <= MaxStreamDims);
    ok &= is_pow2(cfg.StreamFifoDepth) && is_pow2(cfg.StreamWrFifoDepth);
    ok &= (cfg.StreamIdxSizes <= 32'h7);
    ok &= is_pow2(cfg.RepBufEntries);
    ok &= is_pow2(cfg.TcdmBanks) && is_pow2(cfg.TcdmBankWords);
    ok &= (cfg.TcdmBytes == cfg.TcdmBanks * cfg.TcdmBankWords * 8);
    ok &= (cfg.TcdmBytes <= MaxTcdmBytes);
    ok &= is_pow2(cfg.L1Bytes) && is_pow2(cfg.L1Ways) && (cfg.L1Bytes >= cfg.L1Ways * 32 * 4);
    ok &= (cfg.L1MissEntries >= 1) && (cfg.L1MissEntries <= 8);
    ok &= (cfg.L0Lines >= 2) && (cfg.L0Lines <= 8);
    ok &= (cfg.DmaDataWidth == 64 * cfg.DmaLanes) && is_pow2(cfg.DmaLanes);
    ok &= (cfg.DmaMaxReads >= 1) && (cfg.DmaMaxWrites >= 1) && is_pow2(cfg.DmaQueueDepth);
    ok &= (cfg.OffloadDepth >= 2) && (cfg.ScoreboardDepth >= 1);
    ok &= (cfg.ClusterBase[19:0] == 20'h0);
    ok &= (cfg.BootAddrReset[1:0] == 2'b00);
    return ok;
  endfunction

  // Derived quantities shared by several units.
  function automatic int unsigned tcdm_ports(nj_cfg_t cfg);
    // Per core complex: one data port and one port per stream; then the DMA lanes;
    // then the AXI-to-TCDM adapter.
    return cfg.NumHarts * (1 + cfg.NumStreams) + cfg.DmaLanes + 1;
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

endpackage
