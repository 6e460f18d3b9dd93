// Random test of tb_debug_ports: `iters` rounds of debugger operations on random harts
// (existing and nonexistent): halt, resume, register reads (mapped and unmapped, also back
// to back), Access Register commands with random register numbers, sizes and control bits,
// commands held busy by the hart with random accesses during them (cmderr 1), ndmreset
// pulses (also with a command held), dmactive off and on, and power-on resets of both
// domains at a random time inside a round (reset under traffic). Hart halt, resume and
// acknowledge delays are drawn per round. Every read is checked against the model.

// After a power-on reset: the power-on dmstatus, then dmactive.
task automatic rnd_restart();
  expect_rd(ADmstatus, 32'h000c_0c83, "dmstatus after a power-on reset");
  wr(ADmcontrol, 32'h1);
endtask

// Select hart h keeping its halt request bit.
task automatic rnd_select(int unsigned h);
  wr(ADmcontrol, dmc(h, (h < N) ? ref_m.haltreq[h] : 1'b0));
endtask

// Waits until every hart with a halt request is halted (selecting it).
task automatic rnd_settle();
  for (int unsigned h = 0; h < N; h++) begin
    if (ref_m.haltreq[h] && !dbg_rsp[h].halted) begin
      rnd_select(h);
      poll_status(32'h300, 32'h300, $sformatf("halt of hart %0d", h));
    end
  end
endtask

function automatic bit [31:0] rnd_command();
  bit [15:0] regno;
  bit [2:0] size;
  bit [31:0] c;
  unique case ($urandom_range(
      9, 0
  ))
    0, 1, 2: regno = 16'h1000 + 16'($urandom_range(31, 0));
    3, 4: regno = 16'h1020 + 16'($urandom_range(31, 0));
    5: regno = 16'($urandom_range(16'hffff, 16'h1040));
    default: begin
      bit [11:0] csrs[10] = '{
          12'h300,
          12'h301,
          12'h340,
          12'h003,
          12'h7b0,
          12'h7b1,
          12'h7b2,
          12'h7b3,
          12'hf14,
          12'h123
      };
      regno = {4'd0, csrs[$urandom_range(9, 0)]};
    end
  endcase
  size = ($urandom_range(9, 0) < 8) ? 3'd2 : 3'($urandom_range(7, 0));
  c = {8'd0, 1'b0, size, 1'b0, 1'b0, 1'b1, 1'($urandom_range(1, 0)), regno};
  unique case ($urandom_range(
      19, 0
  ))
    0: c[31:24] = 8'($urandom_range(255, 1));
    1: c[23] = 1'b1;
    2: c[19] = 1'b1;
    3: c[18] = 1'b1;
    4: c[17] = 1'b0;
    default: ;
  endcase
  return c;
endfunction

// One random access of any register (no side effect on the abstract state unless idle).
task automatic rnd_access(bit idle);
  bit [6:0] a;
  bit [31:0] v;
  bit [6:0] addrs[12] = '{AData0, AData1, ADmstatus, AHartinfo, AAbstractcs, ACommand,
                          AHaltsum0, 7'h20, 7'h38, 7'h18, 7'h13, 7'h7f};
  a = addrs[$urandom_range(11, 0)];
  if ($urandom_range(1, 0) == 0) begin
    rd(a, v);
  end else if (a != ACommand || !idle) begin
    wr(a, $urandom());
  end
endtask

task automatic rnd_round();
  bit [31:0] v;
  bit [31:0] acs;
  int unsigned h;
  bit [1:0] ops[];
  bit [6:0] addrs[];
  bit [31:0] datas[];
  h = ($urandom_range(4, 0) == 0) ? $urandom_range(15, 0) : $urandom_range(N - 1, 0);
  unique case ($urandom_range(
      11, 0
  ))
    0, 1: begin  // halt
      wr(ADmcontrol, dmc(h, 1));
      if (h < N) poll_status(32'h300, 32'h300, $sformatf("halt of hart %0d", h));
    end
    2: begin  // resume
      rnd_select(h);
      if (h < N && dbg_rsp[h].halted) resume_hart(h);
      else wr(ADmcontrol, dmc(h, 0, 1));
    end
    3: begin  // reads, also back to back
      rnd_select(h);
      ops = '{2'd1, 2'd1, 2'd1, 2'd1};
      addrs = '{ADmstatus, AHaltsum0, AAbstractcs, ADmcontrol};
      datas = '{0, 0, 0, 0};
      if ($urandom_range(1, 0)) dmi_seq(ops, addrs, datas);
      else for (int i = 0; i < 4; i++) rd(addrs[i], v);
    end
    4, 5, 6: begin  // commands, mostly on a halted hart
      if (h < N && $urandom_range(4, 0) != 0) wr(ADmcontrol, dmc(h, 1));
      rnd_select(h);
      rnd_settle();
      rnd_select(h);
      wr(AData0, $urandom());
      if ($urandom_range(1, 0)) wr(AData1, $urandom());
      run_cmd(rnd_command(), acs);
      rd(AData0, v);
      rd(AData1, v);
      if (acs[10:8] != 0 || $urandom_range(3, 0) == 0) wr(AAbstractcs, 32'h700);
    end
    7, 8: begin  // a command held busy by the hart, random accesses meanwhile
      if (h < N && $urandom_range(3, 0) != 0) wr(ADmcontrol, dmc(h, 1));
      rnd_select(h);
      rnd_settle();
      if (h < N && dbg_rsp[h].halted) begin
        bit ndm;
        // A command ended by ndmreset after a busy error is the sticky test's case.
        ndm = ($urandom_range(3, 0) == 0);
        hold_ack[h] = 1'b1;
        wr(ACommand, aar(16'h1000 + 16'($urandom_range(31, 0)), 1'($urandom_range(1, 0))));
        if (!ndm) for (int i = $urandom_range(4, 1); i > 0; i--) rnd_access(0);
        if ($urandom_range(3, 0) == 0) wr(ADmcontrol, dmc($urandom_range(15, 0), 1'($urandom)));
        if (ndm) begin
          wr(ADmcontrol, dmc(h, ref_m.haltreq[h], 0, 0, 1));
          wait_idle(acs);
          wr(ADmcontrol, dmc(h, ref_m.haltreq[h], 0, 0, 0));
        end
        repeat ($urandom_range(20, 0)) @(posedge clk);
        hold_ack = '0;
        wait_idle(acs);
        rd(AData0, v);
        wr(AAbstractcs, 32'h700);
        rnd_settle();
      end
    end
    9: begin  // ndmreset pulse
      rnd_select(h);
      wr(ADmcontrol, dmc(h, (h < N) ? ref_m.haltreq[h] : 1'b0, 0, 0, 1));
      rd(ADmstatus, v);
      rd(AHaltsum0, v);
      wr(ADmcontrol, dmc(h, (h < N) ? ref_m.haltreq[h] : 1'b0, 0, 0, 0));
      poll_status(32'h0100_0000, 32'h0, "ndmresetpending");
      rnd_settle();
      for (int unsigned k = 0; k < N; k++) wr(ADmcontrol, dmc(k, ref_m.haltreq[k], 0, 1));
    end
    10: begin  // dmactive off and on
      wr(ADmcontrol, 32'h0);
      rd(ADmcontrol, v);
      rd(AData0, v);
      wr(ADmcontrol, 32'h1);
    end
    default: begin  // random accesses while idle
      for (int i = $urandom_range(4, 1); i > 0; i--) rnd_access(1);
    end
  endcase
endtask

task automatic test_random(int unsigned iters);
  wr(ADmcontrol, 32'h1);
  for (int unsigned it = 0; it < iters; it++) begin
    int unsigned my_epoch;
    halt_dly_max = $urandom_range(8, 1);
    ack_dly_min = 1;
    ack_dly_max = $urandom_range(6, 1);
    my_epoch = epoch;
    if ($urandom_range(7, 0) == 0) begin
      // A power-on reset of both domains at a random time inside this round.
      fork
        begin
          repeat ($urandom_range(60, 1)) @(posedge clk);
          #0.13;
          por($urandom_range(6, 1));
          por_resets++;
        end
        rnd_round();
      join_any
      wait (epoch != my_epoch && !in_reset);
      disable fork;
      hold_ack = '0;
      rnd_restart();
    end else begin
      rnd_round();
    end
  end
endtask
