// nj_tcdm_xbar_checker: concurrent assertions on nj_tcdm_xbar (bound from nj_tcdm_bind).
//
// Port protocol: a request stays valid and stable until granted; a grant only answers a
// request; every grant is answered exactly two cycles later and no response comes without
// one. Arbitration: at most one grant per bank per cycle, a port granted by at most one
// bank, no grant to a held bank, one-hot response selects, nothing granted while hold_i
// (initialization, MBIST), and no request waits longer than the documented bound
// AgeThreshold + 2 + 3 * (NumPorts - 1) cycles plus 3 cycles for each of up to two scrub
// accesses to its bank (cycles under hold_i are not counted).
module nj_tcdm_xbar_checker #(
    parameter int unsigned NumPorts = 41,
    parameter int unsigned NumBanks = 32,
    parameter int unsigned AgeThreshold = 8
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  hold_i,
    input logic                 [NumPorts-1:0]   port_req_valid_i,
    input nj_pkg::nj_tcdm_req_t [NumPorts-1:0]   port_req_i,
    input logic                 [NumPorts-1:0]   port_gnt_o,
    input nj_pkg::nj_tcdm_rsp_t [NumPorts-1:0]   port_rsp_o,
    input logic                 [NumBanks-1:0]   bank_req_valid_o,
    input logic                 [NumBanks-1:0]   bank_busy_i,
    input nj_pkg::nj_tcdm_rsp_t [NumBanks-1:0]   bank_rsp_i,
    input logic [NumBanks-1:0][NumPorts-1:0]     bank_gnt,
    input logic                 [NumBanks-1:0]   bank_valid_s2_q,
    input logic [NumPorts-1:0][NumBanks-1:0]     port_rsp_sel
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
  else $error("nj_tcdm_xbar_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned ScrubSlack = 6;
  localparam int unsigned WaitBound = AgeThreshold + 2 + 3 * (NumPorts - 1) + ScrubSlack;
  localparam int unsigned WaitWidth = $clog2(WaitBound + 2);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [NumBanks-1:0] gnt_banks;
    logic [WaitWidth-1:0] wait_q;

    for (genvar b = 0; b < NumBanks; b++) begin : gen_bit
      assign gnt_banks[b] = bank_gnt[b][p];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait_q
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!port_req_valid_i[p] || port_gnt_o[p] || hold_i) begin
        wait_q <= '0;
      end else if (wait_q <= WaitWidth'(WaitBound)) begin
        wait_q <= wait_q + WaitWidth'(1);
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        port_req_valid_i[p] && !port_gnt_o[p] |=>
        port_req_valid_i[p] && $stable(
        port_req_i[p]
    ))
    else $error("TCDM port %0d: request changed or dropped before its grant", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        port_gnt_o[p] |-> port_req_valid_i[p])
    else $error("TCDM port %0d: grant without a request", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        port_gnt_o[p] |-> ##2 port_rsp_o[p].valid)
    else $error("TCDM port %0d: no response two cycles after the grant", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        port_rsp_o[p].valid |-> $past(
        port_gnt_o[p], 2
    ))
    else $error("TCDM port %0d: response without a grant two cycles before", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(gnt_banks))
    else $error("TCDM port %0d: granted by more than one bank", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(
        port_rsp_sel[p]
    ))
    else $error("TCDM port %0d: response select not one-hot", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        wait_q <= WaitWidth'(WaitBound))
    else $error("TCDM port %0d: request waited past the arbitration bound", p);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      hold_i |-> (port_gnt_o == '0))
  else $error("TCDM crossbar: grant while held (initialization or MBIST)");

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(bank_gnt[b]))
    else $error("TCDM bank %0d: more than one grant in a cycle", b);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        bank_req_valid_o[b] == (|bank_gnt[b]))
    else $error("TCDM bank %0d: request valid differs from its grants", b);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        bank_busy_i[b] |-> !bank_req_valid_o[b])
    else $error("TCDM bank %0d: grant while the bank is held", b);

    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        bank_rsp_i[b].valid == bank_valid_s2_q[b])
    else $error("TCDM bank %0d: bank response out of step with the crossbar", b);
  end

endmodule
