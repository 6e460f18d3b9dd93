// nj_tb_pkg: the top-level test bench's DPI imports (host mailbox, model and trace
// scoreboard) and classes. One class per file, included here in dependency order.
package nj_tb_pkg;

  // Host mailbox request kinds (nj_host_env.h).
  typedef enum int {
    HostRead = 0,
    HostWrite = 1,
    HostWaitIrq = 2,
    HostDelay = 3,
    HostDone = 4,
    HostQch = 5,
    HostWriteBurst = 6,
    HostReset = 7,
    HostExtIrq = 8,
    HostNow = 9,
    HostDmiRead = 10,
    HostDmiWrite = 11,
    HostModelGpr = 12,
    HostModelFpr = 13,
    HostModelPc = 14,
    HostDmiSeq = 15,
    HostDmiPost = 16,
    HostModelCsr = 17,
    HostModelHalt = 18,
    HostWriteAwOnly = 19,
    HostRtcEdges = 20,
    HostDmiPostAr = 21,
    HostArWatch = 22,
    HostMemQuery = 23,
    HostMemWait = 24,
    HostWriteWOwed = 25,
    HostReadBurstNdm = 26,
    HostReadHoldNdm = 27,
    HostRandom = 28,
    HostNdmSpan = 29,
    HostWriteRunNdm = 30,
    HostArg = 31
  } nj_host_kind_e;

  // Counts of the TCDM bank shadow-memory scoreboard (nj_tcdm_bank_sb, bound in every bank).
  int unsigned bank_sb_reads = 0;
  int unsigned bank_sb_errors = 0;

  // Host mailbox (dv/tb/dpi/nj_host_harness.cc).
  import "DPI-C" function int nj_host_start(
    input string so_path,
    input string image_path,
    input string test_dir,
    input int unsigned cfg_sel,
    input int unsigned cluster_base
  );
  import "DPI-C" function int nj_host_poll(
    output int kind,
    output int unsigned addr,
    output int size,
    output longint unsigned wdata
  );
  import "DPI-C" function void nj_host_complete(
    input longint unsigned rdata,
    input int resp
  );
  import "DPI-C" function void nj_host_join();
  import "DPI-C" function longint unsigned nj_host_burst_word(input int i);
  import "DPI-C" function longint unsigned nj_host_blk_word(input int i);
  import "DPI-C" function void nj_host_blk_store(
    input int i,
    input longint unsigned v
  );
  import "DPI-C" function string nj_host_fail_reason_sv();

  // Model and scoreboards (dv/model/nj_model_dpi.cc).
  import "DPI-C" function int nj_sb_init(
    input int cfg_sel,
    input int hart_id_base
  );
  import "DPI-C" function void nj_sb_host_write(
    input int addr,
    input int size,
    input longint data
  );
  import "DPI-C" function int nj_sb_int(
    input int hart,
    input int pc,
    input int insn,
    input int trap,
    input int cause,
    input int rd_we,
    input int rd_late,
    input int rd,
    input int data
  );
  import "DPI-C" function int nj_sb_int_wb(
    input int hart,
    input int rd,
    input int data
  );
  import "DPI-C" function int nj_sb_fp_issue(
    input int hart,
    input int insn
  );
  import "DPI-C" function int nj_sb_fp_wb(
    input int hart,
    input int rd,
    input longint data
  );
  import "DPI-C" function int nj_sb_final();
  import "DPI-C" function void nj_sb_reset();
  import "DPI-C" function void nj_sb_ext_irq(input int mask);
  import "DPI-C" function int nj_sb_mem_mismatches();
  import "DPI-C" function int nj_sb_ext_image(input string path);
  import "DPI-C" function int nj_sb_ext_byte(
    input int i,
    output int addr,
    output int data
  );
  import "DPI-C" function void nj_sb_ext_err(
    input int lo,
    input int hi
  );
  import "DPI-C" function longint nj_sb_cover(input int point);
  import "DPI-C" function int nj_sb_mem_range(
    input int from,
    output int lo,
    output int hi
  );
  import "DPI-C" function int nj_sb_mem_check(
    input int addr,
    input longint data
  );

  // DMA hooks of the model (dv/model/nj_model_dpi.cc).
  import "DPI-C" function void nj_sb_host_read(
    input int addr,
    input int size
  );
  import "DPI-C" function void nj_sb_dma_fill(input int fill);
  import "DPI-C" function void nj_sb_dma_err_range(
    input int lo,
    input int hi,
    input int resp
  );
  import "DPI-C" function int nj_sb_dma_ext_check(
    input int addr,
    input int data
  );
  import "DPI-C" function int nj_sb_dma_ext_final();

  // Debug following of the model (dv/model/nj_model_dpi.cc): register values a debugger
  // wrote into a halted hart through abstract commands.
  import "DPI-C" function void nj_sb_dbg_gpr(
    input int hart,
    input int rd,
    input int data
  );
  import "DPI-C" function void nj_sb_dbg_fpr(
    input int hart,
    input int rd,
    input longint data
  );
  import "DPI-C" function void nj_sb_dbg_pc(
    input int hart,
    input int pc
  );
  import "DPI-C" function int nj_sb_dbg_halt(input int hart);
  import "DPI-C" function void nj_sb_dbg_csr(
    input int hart,
    input int csr,
    input int data
  );

  `include "nj_axi_mem_cfg.sv"
  `include "nj_axi_mem_probe.sv"
  `include "nj_axi_cov.sv"
  `include "nj_irq_monitor.sv"
  `include "nj_axi_mem_agent.sv"
  `include "nj_qch_cov.sv"
  `include "nj_qch_monitor.sv"
  `include "nj_qch_agent.sv"
  `include "nj_dmi_agent.sv"
  `include "nj_host_port_check.sv"
  `include "nj_axi_host_base.sv"
  `include "nj_axi_host_ndm_ops.sv"
  `include "nj_axi_host_agent.sv"
  `include "nj_trace_monitor.sv"
  `include "nj_mem_sb.sv"
  `include "nj_env.sv"

endpackage
