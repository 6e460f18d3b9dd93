// nj_debug_tb_ref_pkg: reference model of the debug module's DMI registers for the
// ports-only bench, written from "RISC-V External Debug Support" 1.0 (Debug Module
// registers, Abstract Commands) and the fields the debug chapter fixes.
//
// State of the specification: dmactive, ndmreset, hartsel (4 writable bits), per-hart halt
// request, resume request, resume ack and have-reset bits, cmderr, data0, data1 and the
// Access Register command in flight. The bench applies each DMI write at its response
// (wr), each read's side effect at its response (rd_effect), the harts' state each cluster
// cycle (hart_cycle), and the hart's answer to an access (cmd_result, cmd_lost). Whether
// busy is high is given by the bench (its view of the hart port): 0, 1 or Maybe; a busy-
// dependent write with Maybe is a bench sequencing error (bench_errors).
package nj_debug_tb_ref_pkg;

  localparam int unsigned MaxSel = 16;
  localparam int Maybe = 2;

  localparam bit [6:0] AData0 = 7'h04;
  localparam bit [6:0] AData1 = 7'h05;
  localparam bit [6:0] ADmcontrol = 7'h10;
  localparam bit [6:0] ADmstatus = 7'h11;
  localparam bit [6:0] AHartinfo = 7'h12;
  localparam bit [6:0] AAbstractcs = 7'h16;
  localparam bit [6:0] ACommand = 7'h17;
  localparam bit [6:0] AHaltsum0 = 7'h40;

  class nj_debug_tb_ref;
    int unsigned n_harts;
    int unsigned flen;
    bit dmactive;
    bit ndmreset;
    bit [3:0] hartsel;
    bit haltreq[MaxSel];
    bit resume_armed[MaxSel];
    bit resumeack[MaxSel];
    bit havereset[MaxSel];
    bit [2:0] cmderr;
    bit [31:0] data0;
    bit [31:0] data1;
    int pend_maybe;
    // The access in flight (checks passed, not answered yet).
    bit cmd_out;
    int unsigned cmd_hart;
    bit [1:0] exp_kind;
    bit exp_write;
    bit exp_wide;
    bit [11:0] exp_regno;
    bit [63:0] exp_wdata;
    int unsigned bench_errors;
    int unsigned commands;
    int unsigned accesses_sent;
    int unsigned cmderr_set[8];

    function new(int unsigned n, int unsigned f);
      n_harts = n;
      flen = f;
      por();
    endfunction

    function void por();
      dmactive = 0;
      ndmreset = 0;
      hartsel = 0;
      for (int h = 0; h < MaxSel; h++) begin
        haltreq[h] = 0;
        resume_armed[h] = 0;
        resumeack[h] = 0;
        havereset[h] = (h < n_harts);
      end
      cmderr = 0;
      data0 = 0;
      data1 = 0;
      pend_maybe = 0;
      cmd_out = 0;
    endfunction

    function bit exists(int unsigned h);
      return h < n_harts;
    endfunction

    function void set_err(bit [2:0] e);
      if (cmderr == 0) begin
        cmderr = e;
        cmderr_set[e]++;
      end
    endfunction

    // Read value of a register for hart halted states `halted`, busy b, ndmresetpending p.
    function bit [31:0] value(bit [6:0] a, bit [MaxSel-1:0] halted, bit b, bit p);
      bit [31:0] v;
      int unsigned h;
      bit ex;
      bit hl;
      v = 0;
      h = hartsel;
      ex = exists(h);
      hl = ex && halted[h];
      unique case (a)
        AData0: v = data0;
        AData1: v = data1;
        ADmcontrol: v = {12'd0, hartsel, 14'd0, ndmreset, dmactive};
        ADmstatus: begin
          v[24] = p;
          v[19] = ex && havereset[h];
          v[18] = ex && havereset[h];
          v[17] = ex && resumeack[h];
          v[16] = ex && resumeack[h];
          v[15] = !ex;
          v[14] = !ex;
          v[11] = ex && !hl;
          v[10] = ex && !hl;
          v[9] = hl;
          v[8] = hl;
          v[7] = 1'b1;
          v[3:0] = 4'd3;
        end
        AHartinfo: v = 32'h0010_0000;
        AAbstractcs: v = {19'd0, b, 1'b0, cmderr, 8'd2};
        AHaltsum0: begin
          for (int i = 0; i < n_harts; i++) v[i] = halted[i];
        end
        default: v = 0;
      endcase
      return v;
    endfunction

    // Every value a read of `a` may return in this cycle.
    function void candidates(bit [6:0] a, bit [MaxSel-1:0] halted, int busy, ref bit [31:0] q[$]);
      bit [31:0] v;
      for (int b = 0; b < 2; b++) begin
        if (busy != Maybe && b != busy) continue;
        for (int p = 0; p < 2; p++) begin
          if (p != ndmreset && !(p == 1 && pend_maybe > 0)) continue;
          v = value(a, halted, b[0], p[0]);
          if (q.find_first_index(x) with (x == v).size() == 0) q.push_back(v);
        end
      end
    endfunction

    function void need_busy(int busy, string what);
      if (busy == Maybe) begin
        bench_errors++;
        $display("ERROR bench %0t: %s while busy is uncertain", $time, what);
      end
    endfunction

    function void rd_effect(bit [6:0] a, int busy);
      if (dmactive && (a == AData0 || a == AData1)) begin
        need_busy(busy, "data read");
        if (busy == 1) set_err(1);
      end
    endfunction

    function void wr(bit [6:0] a, bit [31:0] d, bit [MaxSel-1:0] halted, int busy);
      bit old_ndm;
      if (a == ADmcontrol) begin
        if (!dmactive) begin
          dmactive = d[0];
          return;
        end
        if (!d[0]) begin
          if (cmd_out) begin
            bench_errors++;
            $display("ERROR bench: dmactive cleared with a command in flight");
          end
          por_dm();
          return;
        end
        old_ndm = ndmreset;
        ndmreset = d[1];
        if (old_ndm && !ndmreset) pend_maybe = 4;
        need_busy(busy, "dmcontrol write");
        if (busy != 1) begin
          hartsel = d[19:16];
          if (exists(hartsel)) begin
            haltreq[hartsel] = d[31];
            if (d[30] && !d[31]) begin
              resumeack[hartsel] = 0;
              if (halted[hartsel]) resume_armed[hartsel] = 1;
            end
            if (d[28] && !old_ndm) havereset[hartsel] = 0;
          end
        end
        if (ndmreset) begin
          for (int h = 0; h < n_harts; h++) havereset[h] = 1;
        end
        return;
      end
      if (!dmactive) return;
      if (a inside {AData0, AData1, AAbstractcs, ACommand}) begin
        need_busy(busy, "abstract register write");
        if (busy == 1) begin
          set_err(1);
          return;
        end
      end
      unique case (a)
        AData0: data0 = d;
        AData1: data1 = d;
        AAbstractcs: cmderr = cmderr & ~d[10:8];
        ACommand: command(d, halted);
        default: ;
      endcase
    endfunction

    // dmactive = 0: the DM state except the have-reset bits.
    function void por_dm();
      bit hr[MaxSel];
      for (int h = 0; h < MaxSel; h++) hr[h] = havereset[h];
      por();
      for (int h = 0; h < MaxSel; h++) havereset[h] = hr[h];
    endfunction

    // Access Register checks in the debug chapter's order.
    function void command(bit [31:0] d, bit [MaxSel-1:0] halted);
      bit [15:0] regno;
      bit [2:0] size;
      bit fpr;
      if (cmderr != 0) return;
      regno = d[15:0];
      size = d[22:20];
      fpr = (regno >= 16'h1020);
      if (d[31:24] != 0) begin
        set_err(2);
      end else if (d[23] || d[19] || d[18]) begin
        set_err(2);
      end else if (!d[17]) begin
        return;
      end else if (!exists(hartsel) || !halted[hartsel]) begin
        set_err(4);
      end else if (regno > 16'h103f) begin
        set_err(3);
      end else if (!(size == 2 || (size == 3 && fpr && flen == 64))) begin
        set_err(2);
      end else begin
        cmd_out = 1;
        cmd_hart = hartsel;
        exp_kind = fpr ? 2'd1 : (regno >= 16'h1000 ? 2'd0 : 2'd2);
        exp_write = d[16];
        exp_wide = (size == 3);
        exp_regno = (regno >= 16'h1000) ? {7'd0, regno[4:0]} : regno[11:0];
        exp_wdata = {data1, data0};
        commands++;
      end
    endfunction

    function void cmd_result(bit err, bit [63:0] rdata);
      cmd_out = 0;
      if (err) begin
        set_err(3);
      end else if (!exp_write) begin
        data0 = rdata[31:0];
        if (exp_wide) data1 = rdata[63:32];
      end
    endfunction

    // The selected hart left the halted state before answering (reset).
    function void cmd_lost();
      cmd_out = 0;
      set_err(4);
    endfunction

    function void hart_cycle(bit [MaxSel-1:0] halted);
      for (int h = 0; h < n_harts; h++) begin
        if (resume_armed[h] && !halted[h]) begin
          resume_armed[h] = 0;
          resumeack[h] = 1;
        end
        if (ndmreset) havereset[h] = 1;
      end
      if (pend_maybe > 0) pend_maybe--;
    endfunction

  endclass

endpackage
