// nj_dma_axi_checker: the DMA's AXI4 manager at the cluster face of its CDC bridge.
//
// Handshakes of AW, W, AR (valid held, payload stable until ready); B and R are FIFO flags
// (held until taken). Bursts are INCR, of the bus size, beat-aligned and inside one 4 KiB
// page. At most MaxReads read bursts await their last R and at most MaxWrites write bursts
// await B (credit counters); W follows its AW, and wlast marks exactly the AW's last beat.
// A B or an R never arrives without an outstanding burst.
module nj_dma_axi_checker #(
    parameter int unsigned DataWidth = 512,
    parameter int unsigned MaxReads  = 16,
    parameter int unsigned MaxWrites = 8
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   aw_valid_i,
    input logic                   aw_ready_i,
    input nj_dma_pkg::nj_dma_ax_t aw_i,
    input logic                   w_valid_i,
    input logic                   w_ready_i,
    input logic [DataWidth/8-1:0] w_strb_i,
    input logic                   w_last_i,
    input logic                   b_valid_i,
    input logic                   b_ready_i,
    input logic                   ar_valid_i,
    input logic                   ar_ready_i,
    input nj_dma_pkg::nj_dma_ax_t ar_i,
    input logic                   r_valid_i,
    input logic                   r_ready_i,
    input logic                   r_last_i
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
  else $error("nj_dma_axi_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned Bytes = DataWidth / 8;
  localparam logic [2:0] Size = 3'($clog2(Bytes));

  nj_dma_handshake_checker #(
      .Width($bits(nj_dma_pkg::nj_dma_ax_t)),
      .Name ("AW")
  ) u_aw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(aw_valid_i),
      .ready_i(aw_ready_i),
      .data_i (aw_i)
  );

  nj_dma_handshake_checker #(
      .Width(Bytes + 1),
      .Name ("W")
  ) u_w (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(w_valid_i),
      .ready_i(w_ready_i),
      .data_i ({w_strb_i, w_last_i})
  );

  nj_dma_handshake_checker #(
      .Width($bits(nj_dma_pkg::nj_dma_ax_t)),
      .Name ("AR")
  ) u_ar (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ar_valid_i),
      .ready_i(ar_ready_i),
      .data_i (ar_i)
  );

  nj_dma_handshake_checker #(
      .Width(1),
      .Name ("B")
  ) u_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(b_valid_i),
      .ready_i(b_ready_i),
      .data_i (1'b0)
  );

  nj_dma_handshake_checker #(
      .Width(1),
      .Name ("R")
  ) u_r (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(r_valid_i),
      .ready_i(r_ready_i),
      .data_i (r_last_i)
  );

  // Burst shape
  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    aw_valid_i |-> (aw_i.burst == nj_pkg::AxiBurstIncr) && (aw_i.size == Size) &&
                   ((aw_i.addr % Bytes) == 0) &&
                   (32'(aw_i.addr[11:0]) + (32'(aw_i.len) + 1) * Bytes <= 4096))
  else $error("dma AW: not an aligned INCR burst of the bus size inside one 4 KiB page");
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    ar_valid_i |-> (ar_i.burst == nj_pkg::AxiBurstIncr) && (ar_i.size == Size) &&
                   ((ar_i.addr % Bytes) == 0) &&
                   (32'(ar_i.addr[11:0]) + (32'(ar_i.len) + 1) * Bytes <= 4096))
  else $error("dma AR: not an aligned INCR burst of the bus size inside one 4 KiB page");

  // Outstanding bursts and W framing, modelled
  int unsigned reads_q;
  int unsigned writes_q;
  int unsigned w_beat_q;
  logic [7:0] aw_len_fifo[$];
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_last_fire;

  assign aw_fire = aw_valid_i && aw_ready_i;
  assign w_fire = w_valid_i && w_ready_i;
  assign b_fire = b_valid_i && b_ready_i;
  assign ar_fire = ar_valid_i && ar_ready_i;
  assign r_last_fire = r_valid_i && r_ready_i && r_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_model
    if (!rst_ni) begin
      reads_q <= 0;
      writes_q <= 0;
      w_beat_q <= 0;
      aw_len_fifo.delete();
    end else begin
      reads_q  <= reads_q + int'(ar_fire) - int'(r_last_fire);
      writes_q <= writes_q + int'(aw_fire) - int'(b_fire);
      if (aw_fire) begin
        aw_len_fifo.push_back(aw_i.len);
      end
      if (w_fire && (aw_len_fifo.size() != 0)) begin
        if (rst_seen_q && (w_last_i != (w_beat_q == int'(aw_len_fifo[0])))) begin
          $error("dma W: wlast does not match the burst length of its AW");
        end
        if (w_beat_q == int'(aw_len_fifo[0])) begin
          w_beat_q <= 0;
          void'(aw_len_fifo.pop_front());
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    w_valid_i |-> (aw_len_fifo.size() != 0) || aw_fire)
  else $error("dma W: a W beat before its AW");
  a_reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) reads_q <= MaxReads)
  else $error("dma AR: more than MaxReads read bursts outstanding");
  a_writes_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) writes_q <= MaxWrites)
  else $error("dma AW: more than MaxWrites write bursts outstanding");
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      b_valid_i |-> writes_q != 0)
  else $error("dma B: a response without an outstanding write burst");
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_valid_i |-> reads_q != 0)
  else $error("dma R: read data without an outstanding read burst");

endmodule
