// nj_ctrl_perf: the live 64-bit performance counters.
//
// Per hart eight counters fed by nj_perf_event_t, per cluster seven fed by the cluster events
// and the TCDM's ECC event counts. The per-hart inputs are registered once here, the cluster
// events once in nj_ctrl: an event in cycle t is counted at the end of t+1. While
// enable_i is low the counters hold. clear_i zeroes every counter at the end of its cycle
// (over an increment of that cycle). The counters are read only through the register block's
// shadow registers, which load core_count_o and cluster_count_o on a snapshot pulse.
module nj_ctrl_perf #(
    parameter int unsigned NumHarts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 enable_i,  // PERF_CTRL.enable
    input logic                                 clear_i,   // PERF_CTRL.clear pulse
    input nj_pkg::nj_perf_event_t [NumHarts-1:0] perf_i,
    input nj_ctrl_pkg::nj_ctrl_evt_t            evt_i,     // registered cluster events
    input logic [nj_pkg::TcdmEvtCountWidth-1:0] ecc_corr_i,    // registered ECC counts
    input logic [nj_pkg::TcdmEvtCountWidth-1:0] ecc_uncorr_i,

    output logic [NumHarts-1:0][nj_ctrl_pkg::NumCoreCounters-1:0][63:0] core_count_o,
    output logic [nj_ctrl_pkg::NumClusterCounters-1:0][63:0]            cluster_count_o
);

  if (NumHarts < 1 || NumHarts > nj_ctrl_pkg::MapHarts) begin : gen_check_num_harts
    $error("nj_ctrl_perf: NumHarts must be 1 to 8");
  end

  localparam int unsigned NumCoreCounters = nj_ctrl_pkg::NumCoreCounters;
  localparam int unsigned NumClusterCounters = nj_ctrl_pkg::NumClusterCounters;
  localparam int unsigned IncWidth = nj_ctrl_pkg::EvtCountWidth;

  nj_pkg::nj_perf_event_t [NumHarts-1:0] perf_q;
  logic [NumHarts-1:0][NumCoreCounters-1:0] core_inc;
  logic [NumClusterCounters-1:0][IncWidth-1:0] cluster_inc;
  logic [NumHarts-1:0][NumCoreCounters-1:0][63:0] core_count_q;
  logic [NumClusterCounters-1:0][63:0] cluster_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_i;
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      core_inc[h][0] = perf_q[h].cycle_active;
      core_inc[h][1] = perf_q[h].instr_retired;
      core_inc[h][2] = perf_q[h].fpu_busy;
      core_inc[h][3] = perf_q[h].stream_stall;
      core_inc[h][4] = perf_q[h].bank_conflict;
      core_inc[h][5] = perf_q[h].l0_miss;
      core_inc[h][6] = perf_q[h].offload_stall;
      core_inc[h][7] = perf_q[h].cycle_gated;
    end
    cluster_inc[0] = evt_i.dma_rd_beats;
    cluster_inc[1] = evt_i.dma_wr_beats;
    cluster_inc[2] = IncWidth'(evt_i.dma_busy);
    cluster_inc[3] = IncWidth'(ecc_corr_i);
    cluster_inc[4] = IncWidth'(ecc_uncorr_i);
    cluster_inc[5] = IncWidth'(evt_i.qch_deny);
    cluster_inc[6] = IncWidth'(evt_i.l1_miss);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_count_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        for (int unsigned c = 0; c < NumCoreCounters; c++) begin
          if (clear_i) begin
            core_count_q[h][c] <= '0;
          end else if (enable_i && core_inc[h][c]) begin
            core_count_q[h][c] <= core_count_q[h][c] + 64'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClusterCounters; c++) begin
        if (clear_i) begin
          cluster_count_q[c] <= '0;
        end else if (enable_i) begin
          cluster_count_q[c] <= cluster_count_q[c] + 64'(cluster_inc[c]);
        end
      end
    end
  end

  // The interrupt sources of the event record are not counted.
  logic unused_evt;
  assign unused_evt = ^{evt_i.dma_done, evt_i.dma_err};

  assign core_count_o = core_count_q;
  assign cluster_count_o = cluster_count_q;

endmodule
