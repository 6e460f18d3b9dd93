// nj_dma_axi_rd_formal_props: proved properties of the DMA read engine's outstanding-burst
// count (nj_dma_axi_rd; bound from nj_dma_formal_bind in simulation and from the proof
// harness in dv/formal).
//
// Interface rules of the AXI side (assumptions in the proof, assertions in simulation): R
// beats come only for an accepted AR (a shadow count of AR handshakes minus last R beats is
// above zero), and a burst's last beat carries rlast where its command's beat count ends.
// Properties: the count of outstanding read bursts (outstanding_i) stays within
// [0, MaxReads] (16 at edge_main, 4 at sensor_node): it never decrements at zero and never
// increments at MaxReads; and it equals the issued ARs not yet completed by a last R beat
// (the AR register plus the shadow count), so the AXI side never has more than MaxReads
// read bursts in flight. Under FORMAL the rules are assumptions and the properties
// immediate assertions; otherwise all are concurrent assertions.
module nj_dma_axi_rd_formal_props #(
    parameter int unsigned MaxReads = 16,
    localparam int unsigned CntWidth = $clog2(MaxReads + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [CntWidth-1:0] outstanding_i,
    input logic                issue_i,
    input logic                head_last_i,
    input logic                ar_valid_o,
    input logic                ar_ready_i,
    input logic                r_valid_i,
    input logic                r_ready_o,
    input logic                r_last_i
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
  else $error("nj_dma_axi_rd_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  logic                r_fire;
  logic                r_done;
  logic [CntWidth-1:0] axi_out_q;
  logic [CntWidth:0]   issued;
  logic                r_legal;
  logic                last_legal;

  assign r_fire = r_valid_i && r_ready_o;
  assign r_done = r_fire && head_last_i;

  // AR handshakes minus bursts completed by their last R beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_axi_out
    if (!rst_ni) begin
      axi_out_q <= '0;
    end else begin
      axi_out_q <= axi_out_q + CntWidth'(ar_valid_o && ar_ready_i) - CntWidth'(r_done);
    end
  end

  assign issued = (CntWidth + 1)'(axi_out_q) + (CntWidth + 1)'(ar_valid_o);
  assign r_legal = !r_valid_i || (axi_out_q != '0);
  assign last_legal = !r_fire || (r_last_i == head_last_i);

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (r_legal);
      assume (last_legal);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (outstanding_i <= CntWidth'(MaxReads));
      assert (issued == (CntWidth + 1)'(outstanding_i));
      if (r_done && !issue_i) assert (outstanding_i != '0);
      if (issue_i && !r_done) assert (outstanding_i != CntWidth'(MaxReads));
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (outstanding_i == CntWidth'(MaxReads));
    end
  end
`else
  a_r_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_legal)
  else $error("dma axi rd: R beat without an accepted AR");

  a_last_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) last_legal)
  else $error("dma axi rd: rlast differs from the burst's beat count");

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      outstanding_i <= CntWidth'(MaxReads))
  else $error("dma axi rd: %0d read bursts outstanding", outstanding_i);

  a_outstanding_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      issued == (CntWidth + 1)'(outstanding_i))
  else $error("dma axi rd: count %0d differs from %0d issued bursts", outstanding_i, issued);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    r_done && !issue_i |-> outstanding_i != '0)
  else $error("dma axi rd: burst completed with none outstanding");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    issue_i && !r_done |-> outstanding_i != CntWidth'(MaxReads))
  else $error("dma axi rd: burst issued with MaxReads outstanding");
`endif

endmodule
