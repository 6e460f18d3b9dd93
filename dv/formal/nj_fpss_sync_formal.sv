// nj_fpss_sync_formal: proof harness of the sync path nj_fpss_sync for SymbiYosys.
//
// Free inputs under the issue stage's and the FPU's rules (FP subsystem chapter, issue
// stage rule 5; assumptions here, asserted in simulation by nj_fpss_checker as noted): S0
// issues one instruction per cycle, so an FPU integer destination and a local result are
// never pushed together; either needs a free slot (the issue stage's count of sync entries
// plus integer results in flight, without this cycle's pop, below two); a local result only
// while no integer result is in flight (a_sync_one_source); an FPU integer result only
// while one is in flight (a_int_result_counted). The write-back drives the result's rd
// from int_rd_head_o and discard 0, as nj_fpss_wb does. The core's ready is free. Reset is
// asserted in the first cycle and may be asserted again at any time. Proved: the integer
// results in flight never exceed two and equal the rd queue's count, nothing is pushed
// into a full queue or buffer, entries held plus results in flight equal the slots in use
// (at most two), sync_valid_o only with a held result and held with a stable payload until
// sync_ready_i; a tracked result (picked by track_i) reaches the core once, behind exactly
// the results issued before it, with its own rd, data and discard flag, and one cycle after
// it entered the buffer when nothing is ahead of it. Without FORMAL the same properties are
// concurrent assertions.
module nj_fpss_sync_formal (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 int_rd_push_i,
    input logic [          4:0] int_rd_i,
    input logic                 wb_int_valid_i,
    input logic [         31:0] wb_int_data_i,
    input logic                 issue_push_i,
    input nj_pkg::nj_sync_rsp_t issue_rsp_i,
    input logic                 sync_ready_i,
    input logic                 track_i
);

  import nj_pkg::*;

  // Tracked result: its FPU result still to come, or waiting for the core.
  typedef enum logic [1:0] {
    TrkIdle   = 2'd0,
    TrkInFpu  = 2'd1,
    TrkResult = 2'd2
  } trk_state_e;

  logic         [4:0] int_rd_head;
  nj_sync_rsp_t       wb_int_rsp;
  logic               sync_valid;
  nj_sync_rsp_t       sync_rsp;

  assign wb_int_rsp.rd = int_rd_head;
  assign wb_int_rsp.data = wb_int_data_i;
  assign wb_int_rsp.discard = 1'b0;

  nj_fpss_sync u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .int_rd_push_i (int_rd_push_i),
      .int_rd_i      (int_rd_i),
      .int_rd_head_o (int_rd_head),
      .wb_int_valid_i(wb_int_valid_i),
      .wb_int_rsp_i  (wb_int_rsp),
      .issue_push_i  (issue_push_i),
      .issue_rsp_i   (issue_rsp_i),
      .sync_valid_o  (sync_valid),
      .sync_rsp_o    (sync_rsp),
      .sync_ready_i  (sync_ready_i)
  );

  localparam logic [1:0] SyncSlots = 2'd2;

  logic               issue_any;
  logic               sync_fire;
  logic         [1:0] inflight_q;  // FPU integer results in flight
  logic         [1:0] used_q;  // results issued and not taken by the core
  logic         [1:0] held;  // results in the sync buffer
  logic               hold_q;  // sync_valid_o without sync_ready_i in the previous cycle
  nj_sync_rsp_t       hold_rsp_q;
  trk_state_e         trk_state_q;
  logic         [1:0] trk_ahead_q;  // results ahead of the tracked one, not yet taken
  logic         [1:0] trk_fpu_ahead_q;  // FPU results ahead of the tracked one
  logic               trk_entered_q;  // the tracked result entered the buffer last cycle
  nj_sync_rsp_t       trk_rsp_q;
  logic               trk_start;
  logic               trk_fpu_ret;
  logic               trk_taken;

  assign issue_any = int_rd_push_i || issue_push_i;
  assign sync_fire = sync_valid && sync_ready_i;
  assign held = 2'(u_dut.u_sync_buffer.out_valid_q) + 2'(u_dut.u_sync_buffer.skid_valid_q);
  assign trk_start = issue_any && track_i && (trk_state_q == TrkIdle);
  assign trk_fpu_ret = (trk_state_q == TrkInFpu) && wb_int_valid_i && (trk_fpu_ahead_q == '0);
  assign trk_taken = (trk_state_q == TrkResult) && sync_fire && (trk_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_count
    if (!rst_ni) begin
      inflight_q <= '0;
      used_q <= '0;
      hold_q <= 1'b0;
    end else begin
      inflight_q <= inflight_q + 2'(int_rd_push_i) - 2'(wb_int_valid_i);
      used_q <= used_q + 2'(issue_any) - 2'(sync_fire);
      hold_q <= sync_valid && !sync_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_hold_rsp
    hold_rsp_q <= sync_rsp;
  end

  // The tracked result: results ahead of it count down as the core takes them; an FPU
  // result first waits for the FPU results ahead of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track_state
    if (!rst_ni) begin
      trk_state_q <= TrkIdle;
      trk_ahead_q <= '0;
      trk_fpu_ahead_q <= '0;
      trk_entered_q <= 1'b0;
    end else begin
      trk_entered_q <= (trk_start && issue_push_i) || trk_fpu_ret;
      if (trk_start) begin
        trk_state_q <= issue_push_i ? TrkResult : TrkInFpu;
        trk_ahead_q <= used_q - 2'(sync_fire);
        trk_fpu_ahead_q <= inflight_q - 2'(wb_int_valid_i);
      end else begin
        if (trk_fpu_ret) begin
          trk_state_q <= TrkResult;
        end else if (trk_state_q == TrkInFpu && wb_int_valid_i) begin
          trk_fpu_ahead_q <= trk_fpu_ahead_q - 1'b1;
        end
        if (trk_taken) begin
          trk_state_q <= TrkIdle;
        end else if (trk_state_q != TrkIdle && sync_fire) begin
          trk_ahead_q <= trk_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_track_data
    if (trk_start) begin
      trk_rsp_q <= issue_push_i ? issue_rsp_i : '{rd: int_rd_i, data: '0, discard: 1'b0};
    end
    if (trk_fpu_ret) begin
      trk_rsp_q.data <= wb_int_data_i;
    end
  end

  // Rules of the issue stage and the FPU.
  logic env_ok;
  assign env_ok = !(int_rd_push_i && issue_push_i) && (!issue_any || (used_q < SyncSlots)) &&
                  (!issue_push_i || (inflight_q == '0)) && (!wb_int_valid_i || (inflight_q != '0));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (rst_ni) assume (env_ok);
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      // In-flight bound and the accounting of every entry.
      assert (inflight_q <= SyncSlots);
      assert (used_q <= SyncSlots);
      assert (2'(u_dut.int_rd_count) == inflight_q);
      assert (held + inflight_q == used_q);
      if (int_rd_push_i) assert (u_dut.int_rd_ready);
      if (wb_int_valid_i || issue_push_i) assert (u_dut.sync_in_ready);
      if (sync_valid) assert (held != '0);
      if (hold_q) assert (sync_valid && (sync_rsp == hold_rsp_q));
      // The tracked result.
      if (trk_state_q == TrkInFpu) assert (trk_fpu_ahead_q < inflight_q);
      if (trk_state_q != TrkIdle) assert (trk_ahead_q < used_q);
      if (trk_fpu_ret) assert (int_rd_head == trk_rsp_q.rd);
      if (trk_state_q == TrkResult && trk_ahead_q == '0) begin
        assert (sync_valid && (sync_rsp == trk_rsp_q));
      end
      if (trk_state_q == TrkInFpu) assert (trk_ahead_q >= trk_fpu_ahead_q);
      if (trk_entered_q && trk_ahead_q == '0) assert (sync_valid);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (held == 2'd2 && !sync_ready_i);
      cover (trk_taken && trk_rsp_q.discard);
      cover (trk_fpu_ret && trk_ahead_q == 2'd1 && held == 2'd1);
      cover (trk_taken && trk_entered_q && (inflight_q == 2'd1));
      cover (trk_state_q == TrkInFpu && trk_fpu_ahead_q == 2'd1 && wb_int_valid_i);
    end
  end
`else
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_q <= SyncSlots && used_q <= SyncSlots);

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 2'(u_dut.int_rd_count) == inflight_q);

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held + inflight_q == used_q);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!int_rd_push_i || u_dut.int_rd_ready) &&
      (!(wb_int_valid_i || issue_push_i) || u_dut.sync_in_ready));

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_valid |-> held != '0);

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q |-> sync_valid && (sync_rsp == hold_rsp_q));

  a_trk_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q != TrkIdle |-> trk_ahead_q < used_q);

  a_trk_fpu_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkInFpu |-> trk_fpu_ahead_q < inflight_q && trk_ahead_q >= trk_fpu_ahead_q);

  a_trk_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_fpu_ret |-> int_rd_head == trk_rsp_q.rd);

  a_trk_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkResult && trk_ahead_q == '0 |-> sync_valid && (sync_rsp == trk_rsp_q));

  a_trk_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_entered_q && trk_ahead_q == '0 |-> sync_valid);
`endif

endmodule
