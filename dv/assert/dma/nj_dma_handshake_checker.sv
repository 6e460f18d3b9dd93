// nj_dma_handshake_checker: valid/ready rules of one internal stream of the DMA engine.
//
// Once valid is high it stays high until ready (no withdrawal), and the payload (Width
// bits, flattened) is stable while valid waits for ready. CheckData = 0 checks the valid
// rule only (streams whose payload is don't-care on some beats). Name labels the messages.
module nj_dma_handshake_checker #(
    parameter int unsigned Width     = 1,
    parameter bit          CheckData = 1'b1,
    parameter string       Name      = "stream"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [Width-1:0] data_i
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
  else $error("nj_dma_handshake_checker: rst_ni high at two clock edges and never asserted");

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      valid_i && !ready_i |=> valid_i)
  else $error("dma %s: valid withdrawn before ready", Name);

  if (CheckData) begin : gen_data
    a_data_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        valid_i && !ready_i |=> $stable(
        data_i
    ))
    else $error("dma %s: payload changed while waiting for ready", Name);
  end

  c_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) valid_i && !ready_i);

endmodule
