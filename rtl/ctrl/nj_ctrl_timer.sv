// nj_ctrl_timer: mtime, the per-hart timer interrupts and the external interrupt registers.
//
// mtime counts rising edges of rtc_i (already synchronized): an edge is a cycle with rtc_i
// high after a cycle with it low; mtime shows the increment in the next cycle. mtip of a hart
// is mtime >= mtimecmp (unsigned, 64 bits) in two registered stages: the 32-bit comparisons
// of the halves, then their combination, so mtip follows a change of mtime or mtimecmp three
// cycles later. meip is irq_ext_i registered once.
module nj_ctrl_timer #(
    parameter int unsigned NumHarts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       rtc_i,       // synchronized real-time clock level
    input  logic [NumHarts-1:0]        irq_ext_i,   // synchronized external interrupts
    input  logic [NumHarts-1:0][63:0]  mtimecmp_i,  // MTIMECMP registers
    output logic [63:0]                mtime_o,
    output logic [NumHarts-1:0]        mtip_o,
    output logic [NumHarts-1:0]        meip_o
);

  if (NumHarts < 1 || NumHarts > nj_ctrl_pkg::MapHarts) begin : gen_check_num_harts
    $error("nj_ctrl_timer: NumHarts must be 1 to 8");
  end

  logic rtc_q;
  logic rtc_rise;
  logic [63:0] mtime_q;

  logic [NumHarts-1:0] hi_gt_q;
  logic [NumHarts-1:0] hi_eq_q;
  logic [NumHarts-1:0] lo_ge_q;
  logic [NumHarts-1:0] mtip_q;
  logic [NumHarts-1:0] meip_q;

  assign rtc_rise = rtc_i && !rtc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtc_q   <= 1'b0;
      mtime_q <= '0;
    end else begin
      rtc_q <= rtc_i;
      if (rtc_rise) begin
        mtime_q <= mtime_q + 64'd1;
      end
    end
  end

  // Stage 1: compare the halves; stage 2: combine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_gt_q <= '0;
      hi_eq_q <= '0;
      lo_ge_q <= '0;
      mtip_q  <= '0;
      meip_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        hi_gt_q[h] <= (mtime_q[63:32] > mtimecmp_i[h][63:32]);
        hi_eq_q[h] <= (mtime_q[63:32] == mtimecmp_i[h][63:32]);
        lo_ge_q[h] <= (mtime_q[31:0] >= mtimecmp_i[h][31:0]);
      end
      mtip_q <= hi_gt_q | (hi_eq_q & lo_ge_q);
      meip_q <= irq_ext_i;
    end
  end

  assign mtime_o = mtime_q;
  assign mtip_o  = mtip_q;
  assign meip_o  = meip_q;

endmodule
