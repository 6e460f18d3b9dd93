// nj_fpss_lsu_formal: proof harness of the FP load/store unit nj_fpss_lsu for SymbiYosys.
//
// Every input is free: accesses from S0 (valid_i with or without ready_o, any kind, address,
// data, rd and box flag), grants (also without a request) and response data and error.
// The TCDM rule of the interfaces chapter fixes which access a response belongs to (the
// one granted two cycles earlier), so the harness needs no constraint on tcdm_rsp_i.
// Reset is asserted in the first cycle and may be asserted again at any time. Proved: the
// unit holds exactly the accesses accepted and not granted (at most two, ready_o while
// fewer, tcdm_req_valid_o while any, idle_o when nothing is outstanding), a request is held
// with a stable payload until granted, a completion (caq_pop_o, write-back, errors) comes
// exactly three cycles after each grant and never otherwise; a tracked access (picked by
// track_i) is requested behind the accesses ahead of it with its word address, write
// enable, byte enables, write data, hart and no AMO, and three cycles after its grant a
// load writes its rd once with the response's word or FP32 half (NaN-boxed when box_i was
// set; Flen bits), or with an error writes nothing and raises ld_err_o and pend_clr_o; a
// store raises st_err_o on an error; caq_pop_o pulses once. While every presented request
// is granted in its first cycle, ready_o stays high and an accepted access is presented in
// the next cycle (one access per cycle). Without FORMAL the properties are concurrent.
module nj_fpss_lsu_formal #(
    parameter int unsigned Flen = 64
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [          2:0] hart_idx_i,
    input logic                 valid_i,
    input logic                 store_i,
    input logic                 double_i,
    input logic [         31:0] addr_i,
    input logic [         63:0] wdata_i,
    input logic [          4:0] rd_i,
    input logic                 box_i,
    input logic                 tcdm_gnt_i,
    input nj_pkg::nj_tcdm_rsp_t tcdm_rsp_i,
    input logic                 track_i
);

  import nj_pkg::*;

  // Tracked access: waiting in the unit, or granted and waiting for its completion.
  typedef enum logic [1:0] {
    TrkIdle    = 2'd0,
    TrkQueued  = 2'd1,
    TrkGranted = 2'd2
  } trk_state_e;

  typedef struct packed {
    logic        store;
    logic        fp64;
    logic [18:2] addr;
    logic [63:0] wdata;
    logic [4:0]  rd;
    logic        box;
    logic [2:0]  hart;
  } trk_acc_t;

  logic            ready;
  logic            req_valid;
  nj_tcdm_req_t    req;
  logic            wb_we;
  logic [     4:0] wb_rd;
  logic [Flen-1:0] wb_data;
  logic            pend_clr;
  logic            caq_pop;
  logic            ld_err;
  logic            st_err;
  logic            idle;

  nj_fpss_lsu #(
      .Flen(Flen)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hart_idx_i      (hart_idx_i),
      .valid_i         (valid_i),
      .ready_o         (ready),
      .store_i         (store_i),
      .double_i        (double_i),
      .addr_i          (addr_i),
      .wdata_i         (wdata_i),
      .rd_i            (rd_i),
      .box_i           (box_i),
      .tcdm_req_valid_o(req_valid),
      .tcdm_req_o      (req),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .tcdm_rsp_i      (tcdm_rsp_i),
      .wb_we_o         (wb_we),
      .wb_rd_o         (wb_rd),
      .wb_data_o       (wb_data),
      .pend_clr_o      (pend_clr),
      .caq_pop_o       (caq_pop),
      .ld_err_o        (ld_err),
      .st_err_o        (st_err),
      .idle_o          (idle)
  );

  logic         acc_fire;
  logic         gnt_fire;
  logic [  1:0] queued_q;  // accepted and not granted
  logic [  2:0] gnt_dly_q;  // grants 1, 2 and 3 cycles ago
  logic         hold_q;  // a request was presented and not granted in the previous cycle
  nj_tcdm_req_t hold_req_q;
  logic         all_gnt_q;  // every presented request granted in its first cycle
  trk_state_e   trk_state_q;
  logic [  1:0] trk_ahead_q;  // queued accesses ahead of the tracked one
  logic [  1:0] trk_age_q;  // cycles since the tracked grant, minus one
  logic         trk_new_q;  // the tracked access was accepted in the previous cycle
  trk_acc_t     trk_q;
  logic         trk_err_q;
  logic [ 63:0] trk_rdata_q;
  logic         trk_start;
  logic         trk_done;
  logic [  2:0] acc_run_q;  // consecutive cycles with an accepted access (saturating)

  assign acc_fire = valid_i && ready;
  assign gnt_fire = req_valid && tcdm_gnt_i;
  assign trk_start = acc_fire && track_i && (trk_state_q == TrkIdle);
  assign trk_done = (trk_state_q == TrkGranted) && (trk_age_q == 2'd2);

  // Accesses in the unit and the grant history.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_count
    if (!rst_ni) begin
      queued_q  <= '0;
      gnt_dly_q <= '0;
      hold_q    <= 1'b0;
      all_gnt_q <= 1'b1;
      acc_run_q <= '0;
    end else begin
      queued_q  <= queued_q + 2'(acc_fire) - 2'(gnt_fire);
      gnt_dly_q <= {gnt_dly_q[1:0], gnt_fire};
      hold_q    <= req_valid && !tcdm_gnt_i;
      if (req_valid && !tcdm_gnt_i) all_gnt_q <= 1'b0;
      if (!acc_fire) begin
        acc_run_q <= '0;
      end else if (acc_run_q != 3'd7) begin
        acc_run_q <= acc_run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_hold_req
    hold_req_q <= req;
  end

  // The tracked access: the accesses ahead of it count down with each grant; once it is
  // granted, its age counts the cycles to its completion.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track_state
    if (!rst_ni) begin
      trk_state_q <= TrkIdle;
      trk_ahead_q <= '0;
      trk_age_q   <= '0;
      trk_new_q   <= 1'b0;
    end else begin
      trk_new_q <= trk_start;
      if (trk_start) begin
        trk_state_q <= TrkQueued;
        trk_ahead_q <= queued_q - 2'(gnt_fire);
      end else if (trk_state_q == TrkQueued && gnt_fire) begin
        if (trk_ahead_q == '0) begin
          trk_state_q <= TrkGranted;
          trk_age_q   <= '0;
        end else begin
          trk_ahead_q <= trk_ahead_q - 1'b1;
        end
      end else if (trk_state_q == TrkGranted) begin
        if (trk_done) begin
          trk_state_q <= TrkIdle;
        end else begin
          trk_age_q <= trk_age_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_track_data
    if (trk_start) begin
      trk_q.store  <= store_i;
      trk_q.fp64 <= double_i;
      trk_q.addr   <= addr_i[18:2];
      trk_q.wdata  <= wdata_i;
      trk_q.rd     <= rd_i;
      trk_q.box    <= box_i;
      trk_q.hart   <= hart_idx_i;
    end
    // The response of the tracked access: two cycles after its grant (age 1).
    if (trk_state_q == TrkGranted && trk_age_q == 2'd1) begin
      trk_err_q   <= tcdm_rsp_i.err;
      trk_rdata_q <= tcdm_rsp_i.rdata;
    end
  end

  // Expected request and load value of the tracked access (FP LSU chapter).
  nj_tcdm_req_t          exp_req;
  logic         [  31:0] exp_half;
  logic         [  63:0] exp_value;
  logic                  exp_load;

  always_comb begin : proc_expected
    exp_req.addr = trk_q.addr[18:3];
    exp_req.we = trk_q.store;
    exp_req.be = trk_q.fp64 ? 8'hff : (trk_q.addr[2] ? 8'hf0 : 8'h0f);
    exp_req.wdata = trk_q.fp64 ? trk_q.wdata : {trk_q.wdata[31:0], trk_q.wdata[31:0]};
    exp_req.amo = TcdmAmoNone;
    exp_req.hart = trk_q.hart;
    exp_half = trk_q.addr[2] ? trk_rdata_q[63:32] : trk_rdata_q[31:0];
    if (trk_q.fp64) begin
      exp_value = trk_rdata_q;
    end else if (trk_q.box) begin
      exp_value = {32'hffff_ffff, exp_half};
    end else begin
      exp_value = {32'h0000_0000, exp_half};
    end
    exp_load = !trk_q.store;
  end

  logic any_completion;
  assign any_completion = caq_pop || wb_we || pend_clr || ld_err || st_err;

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      // Occupancy: the accesses accepted and not granted, at most two.
      assert (queued_q <= 2'd2);
      assert (ready == (queued_q != 2'd2));
      assert (req_valid == (queued_q != 2'd0));
      assert (idle == ((queued_q == 2'd0) && (gnt_dly_q == 3'b000)));
      // A request is held with its payload until granted.
      if (hold_q) assert (req_valid && (req == hold_req_q));
      // One completion three cycles after each grant, none otherwise.
      assert (caq_pop == gnt_dly_q[2]);
      if (!gnt_dly_q[2]) assert (!any_completion);
      // The tracked access.
      if (trk_state_q == TrkQueued) assert (trk_ahead_q < queued_q);
      if (trk_state_q == TrkQueued && trk_ahead_q == '0) begin
        assert (req_valid && (req == exp_req));
      end
      if (trk_state_q == TrkGranted) assert (gnt_dly_q[trk_age_q]);
      if (trk_done) begin
        assert (caq_pop);
        assert (wb_we == (exp_load && !trk_err_q));
        assert (ld_err == (exp_load && trk_err_q));
        assert (pend_clr == (exp_load && trk_err_q));
        assert (st_err == (!exp_load && trk_err_q));
        if (wb_we) assert ((wb_rd == trk_q.rd) && (wb_data == Flen'(exp_value)));
      end
      // Grants in every cycle sustain one access per cycle.
      if (all_gnt_q) assert (ready);
      if (all_gnt_q && trk_new_q) assert (trk_ahead_q == '0);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (trk_done && exp_load && !trk_err_q && !trk_q.fp64 && trk_q.box);
      cover (trk_done && exp_load && trk_err_q);
      cover (trk_done && !exp_load && trk_err_q && trk_q.fp64);
      cover (trk_state_q == TrkQueued && trk_ahead_q == 2'd1 && !ready && hold_q);
      cover (all_gnt_q && (acc_run_q == 3'd4) && caq_pop && wb_we);
    end
  end
`else
  a_queued_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q <= 2'd2);

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready == (queued_q != 2'd2));

  a_req_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid == (queued_q != 2'd0));

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle == ((queued_q == 2'd0) && (gnt_dly_q == 3'b000)));

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q |-> req_valid && (req == hold_req_q));

  a_caq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) caq_pop == gnt_dly_q[2]);

  a_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gnt_dly_q[2] |-> !any_completion);

  a_trk_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkQueued |-> trk_ahead_q < queued_q);

  a_trk_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkQueued && trk_ahead_q == '0 |-> req_valid && (req == exp_req));

  a_trk_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_state_q == TrkGranted |-> gnt_dly_q[trk_age_q]);

  a_trk_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_done |-> caq_pop && (wb_we == (exp_load && !trk_err_q)) &&
      (ld_err == (exp_load && trk_err_q)) && (pend_clr == (exp_load && trk_err_q)) &&
      (st_err == (!exp_load && trk_err_q)));

  a_trk_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_done && wb_we |-> (wb_rd == trk_q.rd) && (wb_data == Flen'(exp_value)));

  a_rate_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_gnt_q |-> ready);

  a_rate_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      all_gnt_q && trk_new_q |-> trk_ahead_q == '0);
`endif

endmodule
