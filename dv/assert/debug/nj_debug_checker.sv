// nj_debug_checker: concurrent assertions on the debug module: the DMI response handshake
// on the SoC side, the abstract command handshake with the harts (one-hot select, held
// until acknowledged, stable payload, busy while outstanding, only to a halted hart), and
// the resume request, and dmstatus.ndmresetpending: 1 while ndmreset or the held release
// of the system reset (sys_rst_held_i) is 1. Attached by bind (nj_debug_bind.sv); no
// effect on the design.
module nj_debug_checker #(
    parameter int unsigned NumHarts = 8
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       soc_clk_i,
    input logic                       soc_rst_ni,
    // DMI, SoC side
    input logic                       dmi_req_valid_i,
    input logic                       dmi_req_ready_i,
    input nj_debug_pkg::nj_dmi_req_t  dmi_req_i,
    input logic                       dmi_rsp_valid_i,
    input logic                       dmi_rsp_ready_i,
    input nj_debug_pkg::nj_dmi_rsp_t  dmi_rsp_i,
    // harts
    input logic [NumHarts-1:0]        cmd_valid_i,
    input logic [NumHarts-1:0]        cmd_ack_i,
    input logic [NumHarts-1:0]        halted_i,
    input logic [NumHarts-1:0]        resumereq_i,
    input logic [NumHarts-1:0]        sel_i,
    input logic                       busy_i,
    input logic [11:0]                cmd_regno_i,
    input logic [63:0]                cmd_wdata_i,
    input logic                       cmd_write_i,
    // reset request, held release, dmstatus
    input logic                       ndmreset_i,
    input logic                       sys_rst_held_i,
    input logic [31:0]                dmstatus_i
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
  else $error("nj_debug_checker: rst_ni high at two clock edges and never asserted");

  logic soc_rst_seen_q;
  initial soc_rst_seen_q = 1'b0;
  always @(posedge soc_clk_i or negedge soc_rst_ni) begin : proc_soc_rst_seen
    if (!soc_rst_ni) soc_rst_seen_q <= 1'b1;
  end
  a_soc_rst_seen :
  assert property (@(posedge soc_clk_i) disable iff (1'b0)
      soc_rst_ni && !soc_rst_seen_q |=> !soc_rst_ni || soc_rst_seen_q)
  else $error("nj_debug_checker: soc_rst_ni high at two clock edges and never asserted");

  // SoC side: a response stays valid and stable until taken; the requester's payload is
  // the SoC's obligation (checked so that a broken DMI agent is seen).
  a_dmi_rsp_hold :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
    dmi_rsp_valid_i && !dmi_rsp_ready_i |=> dmi_rsp_valid_i && $stable(
      dmi_rsp_i
  ))
  else $error("nj_debug: DMI response changed before it was taken");

  a_dmi_req_hold :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
    dmi_req_valid_i && !dmi_req_ready_i |=> dmi_req_valid_i && $stable(
      dmi_req_i
  ))
  else $error("nj_debug: DMI request changed before it was accepted");

  a_dmi_rsp_ok :
  assert property (@(posedge soc_clk_i) disable iff (!soc_rst_ni || !soc_rst_seen_q)
    dmi_rsp_valid_i |-> (dmi_rsp_i.resp == 2'b00))
  else $error("nj_debug: DMI response not success");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q); a_sel_onehot :
  assert property ($onehot0(sel_i))
  else $error("nj_debug: command hart select not one-hot");

  a_cmd_onehot :
  assert property ($onehot0(cmd_valid_i))
  else $error("nj_debug: command sent to more than one hart");

  a_cmd_in_sel :
  assert property ((cmd_valid_i & ~sel_i) == '0)
  else $error("nj_debug: command to a hart that is not selected");

  a_cmd_busy :
  assert property ((|cmd_valid_i) |-> busy_i)
  else $error("nj_debug: command outstanding while abstractcs.busy is low");

  a_cmd_payload_stable :
  assert property ((|cmd_valid_i) && !$rose(
      |cmd_valid_i
  ) |-> $stable(
      cmd_regno_i
  ) && $stable(
      cmd_wdata_i
  ) && $stable(
      cmd_write_i
  ))
  else $error("nj_debug: command payload changed while valid");

  a_ndmresetpending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (ndmreset_i || sys_rst_held_i) |-> dmstatus_i[24])
  else $error("nj_debug: ndmresetpending low while ndmreset or the held release is 1");

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    a_cmd_halted :
    assert property ($rose(cmd_valid_i[h]) |-> halted_i[h])
    else $error("nj_debug: command to a running hart");

    a_cmd_drop :
    assert property (cmd_valid_i[h] && !halted_i[h] |=> !cmd_valid_i[h])
    else $error("nj_debug: command kept for a hart that left Debug Mode");

    a_cmd_hold :
    assert property (cmd_valid_i[h] && !cmd_ack_i[h] && halted_i[h] |=> cmd_valid_i[h])
    else $error("nj_debug: command withdrawn before the hart acknowledged it");

    a_cmd_start :
    assert property ($rose(cmd_valid_i[h]) |-> !cmd_ack_i[h])
    else $error("nj_debug: command raised while the hart still acknowledges the last one");

    a_resume_halted :
    assert property ($rose(resumereq_i[h]) |-> halted_i[h])
    else $error("nj_debug: resume request to a running hart");
  end

endmodule
