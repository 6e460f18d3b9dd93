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

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> valid_i)
  else $error("dma %s: valid withdrawn before ready", Name);

  if (CheckData) begin : gen_data
    a_data_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> $stable(data_i))
    else $error("dma %s: payload changed while waiting for ready", Name);
  end

  c_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i);

endmodule
