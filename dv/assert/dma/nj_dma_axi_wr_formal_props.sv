// nj_dma_axi_wr_formal_props: proved properties of the DMA write engine's outstanding-burst
// count (nj_dma_axi_wr; bound from nj_dma_formal_bind in simulation and from the proof
// harness in dv/formal).
//
// Interface rule of the AXI side (an assumption in the proof, an assertion in simulation):
// B comes only for an accepted AW (a shadow count of AW handshakes minus B handshakes is
// above zero). Properties: the count of write bursts awaiting their B (outstanding_i) stays
// within [0, MaxWrites] (8 at edge_main, 4 at sensor_node): it never decrements at zero and
// never increments at MaxWrites; and it equals the issued AWs not yet answered by a B (the
// AW register plus the shadow count). Under FORMAL the rule is an assumption and the
// properties immediate assertions; otherwise all are concurrent assertions.
module nj_dma_axi_wr_formal_props #(
    parameter int unsigned MaxWrites = 8,
    localparam int unsigned CntWidth = $clog2(MaxWrites + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [CntWidth-1:0] outstanding_i,
    input logic                issue_i,
    input logic                aw_valid_o,
    input logic                aw_ready_i,
    input logic                b_valid_i,
    input logic                b_ready_o
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_dma_axi_wr_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  logic                b_fire;
  logic [CntWidth-1:0] axi_out_q;
  logic [CntWidth:0]   issued;
  logic                b_legal;

  assign b_fire = b_valid_i && b_ready_o;

  // AW handshakes minus B handshakes.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_axi_out
    if (!rst_ni) begin
      axi_out_q <= '0;
    end else begin
      axi_out_q <= axi_out_q + CntWidth'(aw_valid_o && aw_ready_i) - CntWidth'(b_fire);
    end
  end

  assign issued = (CntWidth + 1)'(axi_out_q) + (CntWidth + 1)'(aw_valid_o);
  assign b_legal = !b_valid_i || (axi_out_q != '0);

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (b_legal);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (outstanding_i <= CntWidth'(MaxWrites));
      assert (issued == (CntWidth + 1)'(outstanding_i));
      if (b_fire && !issue_i) assert (outstanding_i != '0);
      if (issue_i && !b_fire) assert (outstanding_i != CntWidth'(MaxWrites));
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (outstanding_i == CntWidth'(MaxWrites));
    end
  end
`else
  a_b_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_legal)
  else $error("dma axi wr: B without an accepted AW");

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      outstanding_i <= CntWidth'(MaxWrites))
  else $error("dma axi wr: %0d write bursts outstanding", outstanding_i);

  a_outstanding_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      issued == (CntWidth + 1)'(outstanding_i))
  else $error("dma axi wr: count %0d differs from %0d issued bursts", outstanding_i, issued);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    b_fire && !issue_i |-> outstanding_i != '0)
  else $error("dma axi wr: B taken with none outstanding");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    issue_i && !b_fire |-> outstanding_i != CntWidth'(MaxWrites))
  else $error("dma axi wr: burst issued with MaxWrites outstanding");
`endif

endmodule
