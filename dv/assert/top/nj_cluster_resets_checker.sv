// nj_cluster_resets_checker: concurrent assertions on the reset sequence of
// nj_cluster_resets, attached by bind (nj_top_bind.sv); no effect on the design.
//
// Cluster domain: the request is held until the SoC domain's acknowledge; the held level
// is high from the cycle after ndmreset and while the request or the acknowledge is; the
// cluster system reset asserts only two cycles after the acknowledge (so after soc_req_q),
// stays asserted while the acknowledge is high and releases only after two cycles without
// it. SoC domain: soc_req_q stays until the SoC system reset is requested; that request
// rises only with the cluster reset seen asserted, and the SoC system reset asserts only
// two cycles after it and stays asserted while it is high; drain mode covers soc_req_q
// and the SoC system reset and ends only after a cycle with no face open; the SoC system
// reset releases only after a cycle with soc_req_q low and no face open.
module nj_cluster_resets_checker (
    // cluster domain
    input logic clk_i,
    input logic rst_ni,
    input logic ndmreset_i,
    input logic cl_req_i,
    input logic soc_ack_i,
    input logic sys_rst_ni,
    input logic sys_rst_held_i,
    // SoC domain
    input logic soc_clk_i,
    input logic soc_rst_ni,
    input logic face_open_i,
    input logic soc_req_i,
    input logic soc_sys_req_i,
    input logic cl_rst_seen_i,
    input logic soc_sys_rst_ni,
    input logic soc_drain_i
);

  // Reset seen, per domain: the properties hold once the checker has seen its reset
  // asserted (a reset net that starts low has no falling edge; flops keep random initial
  // values up to the first edge). A reset never seen asserted fails a_*rst_seen.
  logic rst_seen_q;
  logic soc_rst_seen_q;
  initial rst_seen_q = 1'b0;
  initial soc_rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  always @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_soc_rst_seen
    if (!soc_rst_ni) soc_rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_cluster_resets_checker: rst_ni high at two clock edges and never asserted");
  a_soc_rst_seen :
  assert property (@(posedge soc_clk_i) disable iff (1'b0)
      soc_rst_ni && !soc_rst_seen_q |=> !soc_rst_ni || soc_rst_seen_q)
  else $error("nj_cluster_resets_checker: soc_rst_ni high at two edges and never asserted");

  // ---------------------------------------------------------------------------------------
  // Cluster domain
  // ---------------------------------------------------------------------------------------
  a_cl_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      cl_req_i && !soc_ack_i |=> cl_req_i)
  else $error("nj_cluster_resets: request dropped before the SoC domain acknowledged it");

  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      ndmreset_i || cl_req_i || soc_ack_i |=> sys_rst_held_i)
  else $error("nj_cluster_resets: sys_rst_held_o low while the system reset is requested");

  a_sys_assert :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $fell(
      sys_rst_ni
  ) |-> $past(
      soc_ack_i, 2
  ))
  else $error("nj_cluster_resets: cluster system reset asserted without the SoC's request");

  a_sys_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !sys_rst_ni && soc_ack_i |=> !sys_rst_ni)
  else $error("nj_cluster_resets: cluster system reset released while requested");

  a_sys_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $rose(
      sys_rst_ni
  ) |-> !$past(
      soc_ack_i
  ) && !$past(
      soc_ack_i, 2
  ))
  else $error("nj_cluster_resets: cluster system reset released early");

  // ---------------------------------------------------------------------------------------
  // SoC domain
  // ---------------------------------------------------------------------------------------
  a_soc_req_hold :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
      soc_req_i && !soc_sys_req_i |=> soc_req_i)
  else $error("nj_cluster_resets: SoC request dropped before the SoC system reset request");

  a_soc_sys_req_after_cl :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q) $rose(
      soc_sys_req_i
  ) |-> $past(
      cl_rst_seen_i && soc_req_i
  ))
  else $error("nj_cluster_resets: SoC system reset requested before the cluster reset");

  a_soc_sys_req_in_req :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
      soc_sys_req_i |-> soc_req_i)
  else $error("nj_cluster_resets: SoC system reset request outside the SoC request");

  a_soc_sys_assert :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q) $fell(
      soc_sys_rst_ni
  ) |-> $past(
      soc_sys_req_i, 2
  ))
  else $error("nj_cluster_resets: SoC system reset asserted without its request");

  a_soc_sys_hold :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
      !soc_sys_rst_ni && soc_sys_req_i |=> !soc_sys_rst_ni)
  else $error("nj_cluster_resets: SoC system reset released while requested");

  a_soc_sys_release :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q) $rose(
      soc_sys_rst_ni
  ) |-> !$past(
      soc_req_i
  ) && !$past(
      face_open_i
  ))
  else $error("nj_cluster_resets: SoC system reset released with a face open or requested");

  a_drain_covers :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
      soc_req_i || !soc_sys_rst_ni |-> soc_drain_i)
  else $error("nj_cluster_resets: SoC request or system reset outside drain mode");

  a_drain_end :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q) $fell(
      soc_drain_i
  ) |-> !$past(
      face_open_i
  ))
  else $error("nj_cluster_resets: drain mode ended with a face open");

endmodule
