// nj_tcdm_xbar_formal: proof harness of the TCDM crossbar's starvation bound.
//
// The TCDM chapter's bound: a request waits at most AgeThreshold + 2 + 3 * (NumPorts - 1)
// cycles from its first cycle to its grant, not counting cycles under hold and scrub
// accesses. Requests of every port (valid, address, kind) are free; the tracked port (a
// free constant) keeps its request stable until granted (the TCDM port rule); the others
// may change or withdraw theirs at any time. hold_i is low (its cycles are not counted by
// the bound) and the banks do not scrub; a bank raises bank_busy_i only as a merging
// request does, in the two cycles after a grant (the bank chapter's g + 1 and g + 2). The
// wait counter of the tracked port must stay within the bound. The simulation form of the
// same bound, with hold cycles and scrub accesses, is nj_tcdm_xbar_checker's wait counter.
module nj_tcdm_xbar_formal #(
    parameter int unsigned NumPorts = 6,
    parameter int unsigned NumBanks = 2,
    parameter int unsigned NumWords = 4096,
    parameter int unsigned AgeThreshold = 8,
    localparam int unsigned PortIdxWidth = $clog2(NumPorts),
    localparam int unsigned Bound = AgeThreshold + 2 + 3 * (NumPorts - 1),
    localparam int unsigned WaitWidth = $clog2(Bound + 2)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                 [NumPorts-1:0] port_req_valid_i,
    input nj_pkg::nj_tcdm_req_t [NumPorts-1:0] port_req_i,
    input logic                 [NumBanks-1:0] bank_busy_i,
    input nj_pkg::nj_tcdm_rsp_t [NumBanks-1:0] bank_rsp_i
);

  logic [NumPorts-1:0] port_gnt;
  logic [NumBanks-1:0] bank_gnt_valid;

  nj_tcdm_xbar #(
      .NumPorts    (NumPorts),
      .NumBanks    (NumBanks),
      .NumWords    (NumWords),
      .AgeThreshold(AgeThreshold)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (1'b0),
      .port_req_valid_i(port_req_valid_i),
      .port_req_i      (port_req_i),
      .port_gnt_o      (port_gnt),
      .port_rsp_o      (),
      .bank_req_valid_o(bank_gnt_valid),
      .bank_req_o      (),
      .bank_port_o     (),
      .bank_busy_i     (bank_busy_i),
      .bank_rsp_i      (bank_rsp_i)
  );

  // The tracked port: a free constant (a register that only keeps its initial value).
  logic [PortIdxWidth-1:0] track_q;

  always_ff @(posedge clk_i) begin : proc_track
    track_q <= track_q;
  end

  logic                  track_wait_q;
  nj_pkg::nj_tcdm_addr_t track_addr_q;
  logic [  NumBanks-1:0] bank_gnt_s1_q;
  logic [  NumBanks-1:0] bank_gnt_s2_q;
  logic [  NumBanks-1:0] bank_busy_q;
  logic [ WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_history
    if (!rst_ni) begin
      track_wait_q  <= 1'b0;
      track_addr_q  <= '0;
      bank_gnt_s1_q <= '0;
      bank_gnt_s2_q <= '0;
      bank_busy_q   <= '0;
    end else begin
      track_wait_q  <= port_req_valid_i[track_q] && !port_gnt[track_q];
      track_addr_q  <= port_req_i[track_q].addr;
      bank_gnt_s1_q <= bank_gnt_valid;
      bank_gnt_s2_q <= bank_gnt_s1_q;
      bank_busy_q   <= bank_busy_i;
    end
  end

  // Cycles the tracked request has waited (saturating past the bound).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!port_req_valid_i[track_q] || port_gnt[track_q]) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    assume (32'(track_q) < NumPorts);
    if (rst_ni) begin
      if (track_wait_q) begin
        assume (port_req_valid_i[track_q] && (port_req_i[track_q].addr == track_addr_q));
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_busy_i[b]) assume (bank_gnt_s1_q[b] || (bank_gnt_s2_q[b] && bank_busy_q[b]));
      end
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (wait_q <= WaitWidth'(Bound));
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (port_gnt[track_q] && (wait_q == WaitWidth'(Bound - 3)));
    end
  end

endmodule
