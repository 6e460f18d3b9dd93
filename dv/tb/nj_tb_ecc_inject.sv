// nj_tb_ecc_inject: test-bench error injection into one TCDM word (stream-error tests).
//
// When the test folder (+test_dir) holds ecc_inject.txt ("<symbol> <byte offset>", written
// by the test's gen.py; the stand-alone model reads the same file), the module takes the
// symbol's address from kernel_syms.h there, and when hart 0 is woken (the host has loaded
// the image) flips two data bits of that 64-bit TCDM word through the SRAM wrapper's
// inject_flip hook, which makes the word uncorrectable for SECDED. The model is told through
// nj_sb_tcdm_poison so that it expects the error where the word is consumed. Without the
// file the module does nothing. It serves until the TCDM has error-injection registers.
module nj_tb_ecc_inject #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input logic clk_i,
    input logic run_i  // hart 0 woken
);

  import "DPI-C" function void nj_sb_tcdm_poison(input int addr);

  localparam int unsigned NumBanks = Cfg.TcdmBanks;
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned RowBits = $clog2(Cfg.TcdmBankWords);

  string sym;
  string test_dir;
  int fd_cfg;
  int unsigned off;
  logic [31:0] addr;
  logic armed;
  logic run_q;
  logic fire;
  logic [31:0] word_idx;

  initial begin
    armed = 1'b0;
    run_q = 1'b0;
    addr = '0;
    off = 0;
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    fd_cfg = $fopen({test_dir, "/ecc_inject.txt"}, "r");
    if (fd_cfg != 0) begin
      int fd;
      string line;
      string name;
      logic [31:0] value;
      if ($fscanf(fd_cfg, "%s %d", sym, off) != 2) begin
        $fatal(1, "nj_tb_ecc_inject: bad ecc_inject.txt");
      end
      $fclose(fd_cfg);
      fd = $fopen({test_dir, "/kernel_syms.h"}, "r");
      if (fd == 0) $fatal(1, "nj_tb_ecc_inject: no %s/kernel_syms.h", test_dir);
      while (!$feof(
          fd
      )) begin
        void'($fgets(line, fd));
        if ($sscanf(line, "#define NJ_SYM_%s 0x%h", name, value) == 2 && name == sym) begin
          addr = value + off;
          armed = 1'b1;
        end
      end
      $fclose(fd);
      if (!armed) $fatal(1, "nj_tb_ecc_inject: symbol %s not in kernel_syms.h", sym);
      $display("ECC INJECT: uncorrectable word at 0x%08x (%s + %0d) when hart 0 wakes", addr, sym,
               off);
    end
  end

  assign word_idx = (addr - Cfg.ClusterBase) >> 3;

  always_ff @(posedge clk_i) begin
    run_q <= run_i;
  end
  assign fire = armed && run_i && !run_q;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    always @(posedge clk_i) begin
      if (fire && (word_idx[BankBits-1:0] == BankBits'(b))) begin
        tb_top.u_cluster.u_body.u_tcdm.gen_bank[b].u_bank.u_sram.inject_flip(
            RowBits'(word_idx >> BankBits), 72'h3);
        nj_sb_tcdm_poison(int'(addr));
        $display("ECC INJECT: bank %0d row %0d flipped", b, word_idx >> BankBits);
      end
    end
  end

endmodule
