// nj_ctrl_checker: concurrent assertions on the ports and the barrier of nj_ctrl.
//
// Hart ports: the request is stable until accepted, exactly one response per accepted
// request. Host AXI port: valid/ready stability on every channel, one B per AW and one R burst
// of len+1 beats per AR with the request's ID (the port holds one AW and one AR at a time).
// Barrier: a release only when every participant has arrived, of all arrived harts at once,
// no response to a waiting hart before its release and one right after it. Hart control: run
// is never cleared, dma_irq is zero.
module nj_ctrl_checker #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input logic clk_i,
    input logic rst_ni,

    input nj_pkg::nj_axi_req_t axi_req_i,
    input nj_pkg::nj_axi_rsp_t axi_rsp_o,

    input logic                  [Cfg.NumHarts-1:0] periph_req_valid_i,
    input nj_pkg::nj_mem32_req_t [Cfg.NumHarts-1:0] periph_req_i,
    input logic                  [Cfg.NumHarts-1:0] periph_req_ready_o,
    input nj_pkg::nj_mem32_rsp_t [Cfg.NumHarts-1:0] periph_rsp_o,
    input nj_pkg::nj_hart_ctrl_t [Cfg.NumHarts-1:0] hart_ctrl_o,

    // Barrier state inside nj_ctrl
    input logic [Cfg.NumHarts-1:0] barrier_mask,
    input logic [Cfg.NumHarts-1:0] barrier_arrived,
    input logic [Cfg.NumHarts-1:0] barrier_release
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_ctrl_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned NumHarts = Cfg.NumHarts;

  // ---------------------------------------------------------------------------------------
  // Hart ports
  // ---------------------------------------------------------------------------------------
  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    logic req_fire;
    logic outstanding_q;

    assign req_fire = periph_req_valid_i[h] && periph_req_ready_o[h];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= 1'b0;
      end else if (req_fire) begin
        outstanding_q <= 1'b1;
      end else if (periph_rsp_o[h].valid) begin
        outstanding_q <= 1'b0;
      end
    end

    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        periph_req_valid_i[h] && !periph_req_ready_o[h] |=>
        periph_req_valid_i[h] && $stable(
        periph_req_i[h]
    ))
    else $error("nj_ctrl: hart %0d request changed before it was accepted", h);

    a_rsp_has_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        periph_rsp_o[h].valid |-> outstanding_q)
    else $error("nj_ctrl: hart %0d response without an outstanding request", h);

    a_one_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        req_fire |-> !outstanding_q || periph_rsp_o[h].valid)
    else $error("nj_ctrl: hart %0d accepted a second request before the response", h);

    a_waiting_no_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        barrier_arrived[h] && !barrier_release[h] |=> !periph_rsp_o[h].valid)
    else $error("nj_ctrl: hart %0d answered while waiting in the barrier", h);

    a_release_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        barrier_release[h] |=> periph_rsp_o[h].valid && !periph_rsp_o[h].err)
    else $error("nj_ctrl: hart %0d released without a response", h);

    a_run_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        hart_ctrl_o[h].run |=> hart_ctrl_o[h].run)
    else $error("nj_ctrl: hart %0d run level cleared", h);

    a_no_dma_irq :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !hart_ctrl_o[h].dma_irq)
    else $error("nj_ctrl: hart %0d dma_irq set while no DMA exists", h);
  end

  // ---------------------------------------------------------------------------------------
  // Barrier
  // ---------------------------------------------------------------------------------------
  a_release_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      barrier_release != '0 |->
      barrier_arrived != '0 && (barrier_mask & ~barrier_arrived) == '0)
  else $error("nj_ctrl: barrier released before every participant arrived");

  a_release_all_arrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      barrier_release != '0 |-> barrier_release == barrier_arrived)
  else $error("nj_ctrl: barrier released only part of the waiting harts");

  a_release_when_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      barrier_arrived != '0 && (barrier_mask & ~barrier_arrived) == '0 |->
      barrier_release == barrier_arrived)
  else $error("nj_ctrl: complete barrier not released");

  // ---------------------------------------------------------------------------------------
  // Host AXI port
  // ---------------------------------------------------------------------------------------
  logic aw_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic aw_open_q;
  logic ar_open_q;
  logic [nj_pkg::AxiIdWidth-1:0] aw_id_q;
  logic [nj_pkg::AxiIdWidth-1:0] ar_id_q;
  logic [7:0] ar_len_q;
  logic [7:0] r_beat_q;

  assign aw_fire = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_o.ar_ready;
  assign b_fire = axi_rsp_o.b_valid && axi_req_i.b_ready;
  assign r_fire = axi_rsp_o.r_valid && axi_req_i.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b0;
      ar_open_q <= 1'b0;
      r_beat_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_open_q <= 1'b1;
      end else if (b_fire) begin
        aw_open_q <= 1'b0;
      end
      if (ar_fire) begin
        ar_open_q <= 1'b1;
      end else if (r_fire && axi_rsp_o.r.last) begin
        ar_open_q <= 1'b0;
      end
      if (r_fire) begin
        r_beat_q <= axi_rsp_o.r.last ? 8'd0 : r_beat_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_id_q <= axi_req_i.aw.id;
    end
    if (ar_fire) begin
      ar_id_q  <= axi_req_i.ar.id;
      ar_len_q <= axi_req_i.ar.len;
    end
  end

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else $error("nj_ctrl: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else $error("nj_ctrl: W changed before it was accepted");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else $error("nj_ctrl: AR changed before it was accepted");

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b
  ))
  else $error("nj_ctrl: B changed before it was accepted");

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r
  ))
  else $error("nj_ctrl: R changed before it was accepted");

  a_one_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) aw_fire |-> !aw_open_q)
  else $error("nj_ctrl: second AW accepted before the B of the first");

  a_one_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) ar_fire |-> !ar_open_q)
  else $error("nj_ctrl: second AR accepted before the last R of the first");

  a_b_has_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_rsp_o.b_valid |-> aw_open_q && axi_rsp_o.b.id == aw_id_q)
  else $error("nj_ctrl: B without a matching AW");

  a_r_has_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_rsp_o.r_valid |-> ar_open_q && axi_rsp_o.r.id == ar_id_q)
  else $error("nj_ctrl: R without a matching AR");

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      axi_rsp_o.r_valid |-> axi_rsp_o.r.last == (r_beat_q == ar_len_q))
  else $error("nj_ctrl: RLAST does not match the burst length");

endmodule
