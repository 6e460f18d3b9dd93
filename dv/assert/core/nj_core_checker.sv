// nj_core_checker: concurrent assertions on the handshakes, credits, queues and one-hot
// selects of nj_core. Attached by bind (nj_core_bind.sv); no effect on the design.
module nj_core_checker #(
    parameter int unsigned OffloadDepth = 8
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    // data ports
    input logic                           tcdm_req_valid_i,
    input nj_pkg::nj_tcdm_req_t           tcdm_req_i,
    input logic                           tcdm_gnt_i,
    input logic                           tcdm_rsp_valid_i,
    input logic                           tcdm_rsp_due_i,  // LSU's grant record
    input logic                           periph_req_valid_i,
    input nj_pkg::nj_mem32_req_t          periph_req_i,
    input logic                           periph_req_ready_i,
    input logic                           ext_req_valid_i,
    input nj_pkg::nj_mem32_req_t          ext_req_i,
    input logic                           ext_req_ready_i,
    // stream configuration
    input logic                           scfg_valid_i,
    input nj_pkg::nj_scfg_req_t           scfg_req_i,
    input logic                           scfg_ready_i,
    // offload credits
    input logic                           offload_valid_i,
    input logic [$clog2(OffloadDepth+1)-1:0] credits_i,
    // fetch
    input logic                           fetch_valid_i,
    input logic                           parked_i,
    input logic                           running_i,        // the fetch stage's own park flag
    input logic                           fetch_on_i,       // !parked && !hold, this cycle
    // TCDM byte enables: the request's and the head entry's be placed by addr[2]
    input logic [7:0]                     tcdm_be_placed_i,
    // late write-back grants and scoreboard
    input logic [3:0]                     wb_grants_i,
    input logic                           sb_alloc_i,
    input logic [4:0]                     sb_alloc_rd_i,
    input logic                           sb_release_i,
    input logic [4:0]                     sb_release_rd_i,
    input logic [31:0]                    sb_busy_i,
    // register file ports
    input logic                           rf_wr0_i,
    input logic [4:0]                     rf_wr0_rd_i,
    input logic                           rf_wr1_i,
    input logic [4:0]                     rf_wr1_rd_i,
    // execute outcome
    input logic                           commit_i,
    input logic                           trap_i,
    // consistency address queue
    input logic                           caq_push_i,
    input logic                           caq_full_i,
    input logic [nj_pkg::CaqCntWidth-1:0] caq_used_i,
    // frep body window and Debug Mode
    input logic [5:0]                     frep_remaining_i, // body instructions to commit
    input logic                           frep_last_i,      // registered: one left
    input logic                           valid_e_i,        // an instruction in execute
    input logic                           mark_d_i,         // halt point or interrupt enters
    input logic                           fpss_abort_i,
    input logic                           halted_i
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
  else $error("nj_core_checker: rst_ni high at two clock edges and never asserted");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q);

  // Requests stay valid and stable until accepted.
  a_tcdm_stable :
  assert property (tcdm_req_valid_i && !tcdm_gnt_i |=> tcdm_req_valid_i && $stable(tcdm_req_i));
  a_periph_stable :
  assert property (periph_req_valid_i && !periph_req_ready_i |=> periph_req_valid_i && $stable(
      periph_req_i
  ));
  a_ext_stable :
  assert property (ext_req_valid_i && !ext_req_ready_i |=> ext_req_valid_i && $stable(ext_req_i));
  a_scfg_stable :
  assert property (scfg_valid_i && !scfg_ready_i |=> scfg_valid_i && $stable(scfg_req_i));

  // The LSU takes a TCDM response in the cycle its grant record marks, not from the
  // response's valid: the two agree (fixed latency, the TCDM port protocol).
  a_tcdm_rsp_record :
  assert property (tcdm_rsp_valid_i == tcdm_rsp_due_i);

  // One data-port target at a time.
  a_port_onehot :
  assert property ($onehot0({tcdm_req_valid_i, periph_req_valid_i, ext_req_valid_i}));

  // Offload only with a credit; credits never exceed the queue depth.
  a_offload_credit :
  assert property (offload_valid_i |-> $past(credits_i) != '0);
  a_credit_bound :
  assert property (credits_i <= ($clog2(OffloadDepth + 1))'(OffloadDepth));

  // No fetch while parked.
  a_parked_no_fetch :
  assert property (parked_i |-> !fetch_valid_i);

  // Output registers loaded with the next cycle's value equal the expressions they replace:
  // the fetch request's valid (not parked, not held), the hart status's parked flag (the
  // complement of the fetch stage's park flag) and the TCDM byte enables.
  a_fetch_valid_reg :
  assert property (fetch_valid_i == fetch_on_i);
  a_parked_reg :
  assert property (parked_i == !running_i);
  a_tcdm_be_reg :
  assert property (tcdm_req_valid_i |-> tcdm_req_i.be == tcdm_be_placed_i);

  // Late write-back: at most one waiting source granted.
  a_wb_onehot :
  assert property ($onehot0(wb_grants_i));

  // Scoreboard: one entry per register (WAW rule), releases only of busy registers.
  a_sb_alloc_free :
  assert property (sb_alloc_i && (sb_alloc_rd_i != 5'd0) |->
                                     !sb_busy_i[sb_alloc_rd_i] ||
                                     (sb_release_i && (sb_release_rd_i == sb_alloc_rd_i)));
  a_sb_release_busy :
  assert property (sb_release_i && (sb_release_rd_i != 5'd0) |-> sb_busy_i[sb_release_rd_i]);

  // The two register-file write ports never hit the same register.
  a_rf_ports :
  assert property (rf_wr0_i && rf_wr1_i && (rf_wr0_rd_i != 5'd0) |-> rf_wr0_rd_i != rf_wr1_rd_i);

  // An instruction either commits or traps.
  a_commit_trap :
  assert property (!(commit_i && trap_i));

  // The consistency address queue never overflows.
  // Retirements (FP LSU completions and abort discards, counted in the ungated domain)
  // never outrun the pushes: the live count stays within the queue.
  a_caq_retire_bound :
  assert property (caq_used_i <= nj_pkg::CaqCntWidth'(nj_pkg::CaqDepth));
  a_caq_overflow :
  assert property (caq_push_i |-> !caq_full_i);

  // The registered last-body flag is the count of one; an instruction marked as a halt
  // point or an interrupt enters execute only outside the window, or as the last body
  // instruction leaves execute (it commits or traps in that cycle).
  a_frep_last :
  assert property (frep_last_i == (frep_remaining_i == 6'd1));
  a_frep_mark :
  assert property (mark_d_i |-> (frep_remaining_i == '0) ||
                                (frep_last_i && valid_e_i && (commit_i || trap_i)));

  // The FP debug abort is a one-cycle pulse, never raised while halted.
  a_dbg_abort_pulse :
  assert property (fpss_abort_i |=> !fpss_abort_i);
  a_dbg_abort_halted :
  assert property (halted_i |-> !fpss_abort_i);

endmodule
