// nj_l1_icache: L1 instruction cache shared by the L0s of all harts.
//
// Cfg.L1Bytes, Cfg.L1Ways ways, 32-byte lines; per way a data SRAM (256 bits) and a meta
// SRAM (tag, tag parity, one parity bit per 32-bit word), valid bits and tree pseudo-LRU in
// flops. One lookup per cycle, round-robin among the L0 ports and the L1's own next-line
// prefetch register (l0_req_valid_i/l0_req_ready_o, ready is the arbiter grant).
// Pipeline: s0 grant and SRAM read; s1 tag compare, parity check and line select into the
// response register; l0_rsp_o is valid two cycles after the request handshake on a hit.
// A miss (or a parity error, which invalidates the way) merges into or allocates a miss
// entry (nj_l1_icache_mshr); refills are 4-beat INCR AXI bursts, one ID per entry; the
// response goes to every L0 port that asked, in the same cycle, never back-pressured. A
// refill error is returned as an error line and not allocated. A flush request from any
// L0 (level) drains s1 and the miss entries, clears every valid bit in one cycle and pulses
// l0_flush_ack_o for each requesting port. l1_miss_o pulses per L0 lookup that misses.
// idle_o (register, for the power controller): in the previous cycle no L0 presented a
// request or a flush, and no lookup, prefetch, miss entry, response or flush was pending.
module nj_l1_icache
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = Cfg.NumHarts
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // L0 ports
    input  logic       [NumPorts-1:0] l0_req_valid_i,
    input  nj_l1_req_t [NumPorts-1:0] l0_req_i,
    output logic       [NumPorts-1:0] l0_req_ready_o,
    output nj_l1_rsp_t [NumPorts-1:0] l0_rsp_o,
    input  logic       [NumPorts-1:0] l0_flush_req_i,
    output logic       [NumPorts-1:0] l0_flush_ack_o,
    // AXI refill manager port
    output nj_axi_req_t               axi_req_o,
    input  nj_axi_rsp_t               axi_rsp_i,
    // performance event and state
    output logic                      l1_miss_o,
    output logic                      idle_o
);

  localparam int unsigned Ways = Cfg.L1Ways;
  localparam int unsigned Sets = Cfg.L1Bytes / (LineBytes * Cfg.L1Ways);
  localparam int unsigned IdxWidth = $clog2(Sets);
  localparam int unsigned TagWidth = LineAddrWidth - IdxWidth;
  localparam int unsigned WordsPerLine = LineBytes / 4;
  localparam int unsigned MetaWidth = TagWidth + 1 + WordsPerLine;
  localparam int unsigned NumReq = NumPorts + 1;  // L0 ports, then the prefetch register
  localparam int unsigned ReqIdxWidth = $clog2(NumReq);
  localparam int unsigned PageLineBits = 12 - $clog2(LineBytes);

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_l1_icache: invalid configuration record");
  end
  if ((Cfg.L1Ways < 1) || (Cfg.L1Ways > 8)) begin : gen_ways_check
    $error("nj_l1_icache: Cfg.L1Ways must be 1 to 8");
  end
  if ((Sets < 2) || ((Sets & (Sets - 1)) != 0)) begin : gen_sets_check
    $error("nj_l1_icache: the number of sets must be a power of two of at least 2");
  end

  typedef enum logic [1:0] {
    FlushIdle  = 2'd0,
    FlushDrain = 2'd1,
    FlushClear = 2'd2
  } flush_state_e;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [IdxWidth-1:0] idx_t;

  typedef struct packed {
    logic [WordsPerLine-1:0] data_par;
    logic                    tag_par;
    tag_t                    tag;
  } meta_t;

  flush_state_e flush_state_q;
  flush_state_e flush_state_d;

  // ---------------------------------------------------------------------------------------
  // s0: arbitration and SRAM read
  // ---------------------------------------------------------------------------------------
  logic                                 pf_valid_q;
  nj_line_addr_t                        pf_line_q;
  logic                                 mshr_lookup_allow;
  logic                                 mshr_busy;
  logic                                 wr_valid;
  nj_line_addr_t                        wr_line;
  logic          [        LineBits-1:0] wr_data;
  logic                                 wr_err;
  logic                                 wr_pf;
  logic                                 lookup_allow;
  logic          [          NumReq-1:0] arb_req;
  logic          [          NumReq-1:0] arb_gnt;
  logic          [     ReqIdxWidth-1:0] arb_gnt_idx;
  logic                                 arb_gnt_valid;
  nj_line_addr_t                        s0_line;
  logic                                 s1_valid_q;
  nj_line_addr_t                        s1_line_q;
  logic          [     ReqIdxWidth-1:0] s1_src_q;

  // No lookup while a flush is in progress, in a refill write cycle (the SRAMs are busy
  // and s1 must be empty in the next cycle for the refill response), or when a miss of
  // this lookup might find no free miss entry.
  assign lookup_allow = (flush_state_q == FlushIdle) && !wr_valid && mshr_lookup_allow;
  assign arb_req = {pf_valid_q, l0_req_valid_i} & {NumReq{lookup_allow}};

  nj_rr_arbiter #(
      .NumReq(NumReq)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .advance_i  (arb_gnt_valid),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  assign l0_req_ready_o = arb_gnt[NumPorts-1:0];

  always_comb begin : proc_s0_line
    s0_line = arb_gnt[NumPorts] ? pf_line_q : '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (arb_gnt[p]) begin
        s0_line = s0_line | l0_req_i[p].addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_s1_valid_reg
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= arb_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin : proc_s1_reg
    if (arb_gnt_valid) begin
      s1_line_q <= s0_line;
      s1_src_q  <= arb_gnt_idx;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tag and data arrays
  // ---------------------------------------------------------------------------------------
  logic  [    Ways-1:0] fill_way;
  logic                 fill;
  meta_t                wr_meta;
  meta_t [    Ways-1:0] rd_meta;
  logic  [    Ways-1:0][LineBits-1:0] rd_data;
  idx_t                 sram_addr;

  assign fill = wr_valid && !wr_err;
  assign sram_addr = wr_valid ? wr_line[IdxWidth-1:0] : s0_line[IdxWidth-1:0];

  always_comb begin : proc_wr_meta
    wr_meta.tag = wr_line[LineAddrWidth-1:IdxWidth];
    wr_meta.tag_par = ^wr_meta.tag;
    for (int unsigned j = 0; j < WordsPerLine; j++) begin
      wr_meta.data_par[j] = ^wr_data[32*j+:32];
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic way_req;
    logic way_we;

    // A write cycle never grants a lookup, so a way is read or written, never both.
    assign way_we  = fill && fill_way[w];
    assign way_req = arb_gnt_valid || way_we;

    nj_tech_sram_sp #(
        .Words(Sets),
        .Width(LineBits)
    ) u_data_sram (
        .clk_i  (clk_i),
        .req_i  (way_req),
        .we_i   (way_we),
        .addr_i (sram_addr),
        .wdata_i(wr_data),
        .rdata_o(rd_data[w])
    );

    nj_tech_sram_sp #(
        .Words(Sets),
        .Width(MetaWidth)
    ) u_meta_sram (
        .clk_i  (clk_i),
        .req_i  (way_req),
        .we_i   (way_we),
        .addr_i (sram_addr),
        .wdata_i(wr_meta),
        .rdata_o(rd_meta[w])
    );
  end

  // ---------------------------------------------------------------------------------------
  // s1: compare, parity, select
  // ---------------------------------------------------------------------------------------
  logic          [    Ways-1:0] rd_valid;
  logic          [    Ways-1:0] rd_pf;
  logic          [    Ways-1:0] way_inval;
  logic          [    Ways-1:0] way_hit;
  logic          [LineBits-1:0] hit_data;
  logic                         s1_from_l0;
  logic                         s1_hit;
  logic                         s1_miss;
  logic          [NumPorts-1:0] s1_mask;
  nj_line_addr_t                s1_next_line;
  logic                         s1_next_same_page;

  nj_l1_icache_lookup #(
      .Ways    (Ways),
      .TagWidth(TagWidth)
  ) u_lookup (
      .valid_i    (rd_valid),
      .meta_i     (rd_meta),
      .data_i     (rd_data),
      .tag_i      (s1_line_q[LineAddrWidth-1:IdxWidth]),
      .way_hit_o  (way_hit),
      .way_inval_o(way_inval),
      .hit_data_o (hit_data)
  );

  assign s1_from_l0 = (s1_src_q != ReqIdxWidth'(NumPorts));
  assign s1_hit = s1_valid_q && (|way_hit);
  assign s1_miss = s1_valid_q && !(|way_hit);
  assign s1_next_line = s1_line_q + 1'b1;
  assign s1_next_same_page = (s1_line_q[PageLineBits-1:0] != '1);

  always_comb begin : proc_s1_mask
    s1_mask = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      s1_mask[p] = s1_from_l0 && (s1_src_q == ReqIdxWidth'(p));
    end
  end

  nj_l1_icache_repl #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_repl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_set_i   (s1_line_q[IdxWidth-1:0]),
      .rd_valid_o (rd_valid),
      .rd_pf_o    (rd_pf),
      .touch_i    (s1_hit && s1_from_l0),
      .touch_set_i(s1_line_q[IdxWidth-1:0]),
      .touch_way_i(way_hit),
      .inval_set_i(s1_line_q[IdxWidth-1:0]),
      .inval_way_i(s1_valid_q ? way_inval : '0),
      .fill_i     (fill),
      .fill_set_i (wr_line[IdxWidth-1:0]),
      .fill_pf_i  (wr_pf),
      .fill_way_o (fill_way),
      .clear_i    (flush_state_q == FlushClear)
  );

  // ---------------------------------------------------------------------------------------
  // Miss entries and refill
  // ---------------------------------------------------------------------------------------
  logic                         mshr_rsp_valid;
  nj_line_addr_t                mshr_rsp_line;
  logic          [LineBits-1:0] mshr_rsp_data;
  logic                         mshr_rsp_err;
  logic          [NumPorts-1:0] mshr_rsp_mask;
  logic                         ar_valid;
  nj_axi_ax_t                   ar;

  nj_l1_icache_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s1_valid_i    (s1_valid_q),
      .lookup_allow_o(mshr_lookup_allow),
      .miss_valid_i  (s1_miss),
      .miss_line_i   (s1_line_q),
      .miss_mask_i   (s1_mask),
      .busy_o        (mshr_busy),
      .wr_valid_o    (wr_valid),
      .wr_line_o     (wr_line),
      .wr_data_o     (wr_data),
      .wr_err_o      (wr_err),
      .wr_pf_o       (wr_pf),
      .rsp_valid_o   (mshr_rsp_valid),
      .rsp_line_o    (mshr_rsp_line),
      .rsp_data_o    (mshr_rsp_data),
      .rsp_err_o     (mshr_rsp_err),
      .rsp_mask_o    (mshr_rsp_mask),
      .ar_valid_o    (ar_valid),
      .ar_o          (ar),
      .ar_ready_i    (axi_rsp_i.ar_ready),
      .r_valid_i     (axi_rsp_i.r_valid),
      .r_i           (axi_rsp_i.r)
  );

  // The cache only reads: AW and W stay idle; B and R are always accepted.
  always_comb begin : proc_axi_req
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = 1'b1;
    axi_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Next-line prefetch register
  // ---------------------------------------------------------------------------------------
  logic pf_load;
  logic s1_hit_pf;

  // Tagged next-line prefetch: an L0 lookup that misses, or that is the first L0 hit on a
  // line the prefetch brought in, prefetches the next line.
  assign s1_hit_pf = s1_hit && s1_from_l0 && (|(way_hit & rd_pf));
  assign pf_load = ((s1_miss && s1_from_l0) || s1_hit_pf) && s1_next_same_page &&
                   (flush_state_q == FlushIdle) && (!pf_valid_q || arb_gnt[NumPorts]);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pf_valid_reg
    if (!rst_ni) begin
      pf_valid_q <= 1'b0;
    end else if (flush_state_q != FlushIdle) begin
      pf_valid_q <= 1'b0;
    end else if (pf_load) begin
      pf_valid_q <= 1'b1;
    end else if (arb_gnt[NumPorts]) begin
      pf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_pf_line_reg
    if (pf_load) begin
      pf_line_q <= s1_next_line;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response register: s1 hits and refill responses never coincide (a refill response
  // follows a write cycle, which granted no lookup).
  // ---------------------------------------------------------------------------------------
  logic                rsp_hit_load;
  logic [NumPorts-1:0] rsp_valid_q;
  nj_line_addr_t       rsp_line_q;
  logic [LineBits-1:0] rsp_data_q;
  logic                rsp_err_q;
  logic                l1_miss_q;

  assign rsp_hit_load = s1_hit && s1_from_l0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid_reg
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      l1_miss_q   <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_hit_load ? s1_mask : (mshr_rsp_valid ? mshr_rsp_mask : '0);
      l1_miss_q   <= s1_miss && s1_from_l0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_reg
    if (rsp_hit_load) begin
      rsp_line_q <= s1_line_q;
      rsp_data_q <= hit_data;
      rsp_err_q  <= 1'b0;
    end else if (mshr_rsp_valid) begin
      rsp_line_q <= mshr_rsp_line;
      rsp_data_q <= mshr_rsp_data;
      rsp_err_q  <= mshr_rsp_err;
    end
  end

  always_comb begin : proc_l0_rsp
    for (int unsigned p = 0; p < NumPorts; p++) begin
      l0_rsp_o[p].valid = rsp_valid_q[p];
      l0_rsp_o[p].addr  = rsp_line_q;
      l0_rsp_o[p].data  = rsp_data_q;
      l0_rsp_o[p].err   = rsp_err_q;
    end
  end

  assign l1_miss_o = l1_miss_q;

  // ---------------------------------------------------------------------------------------
  // Flush: drain, then clear every valid bit in one cycle
  // ---------------------------------------------------------------------------------------
  logic [NumPorts-1:0] flush_ack_q;

  always_comb begin : proc_flush_next
    flush_state_d = flush_state_q;
    unique case (flush_state_q)
      FlushIdle: begin
        // A port is masked in its ack cycle: its L0 lowers the request one cycle later.
        if (|(l0_flush_req_i & ~flush_ack_q)) begin
          flush_state_d = FlushDrain;
        end
      end
      FlushDrain: begin
        if (!s1_valid_q && !mshr_busy) begin
          flush_state_d = FlushClear;
        end
      end
      FlushClear: begin
        flush_state_d = FlushIdle;
      end
      default: begin
        flush_state_d = FlushIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_flush_reg
    if (!rst_ni) begin
      flush_state_q <= FlushIdle;
      flush_ack_q   <= '0;
    end else begin
      flush_state_q <= flush_state_d;
      flush_ack_q   <= (flush_state_q == FlushClear) ? l0_flush_req_i : '0;
    end
  end

  assign l0_flush_ack_o = flush_ack_q;

  // ---------------------------------------------------------------------------------------
  // Idle state for the power controller. Once the cache is idle and no L0 looks up, nothing
  // can start a refill: a miss entry, and hence an AR, comes only from a lookup.
  // ---------------------------------------------------------------------------------------
  logic idle_d;
  logic idle_q;

  assign idle_d = !(|l0_req_valid_i) && !(|l0_flush_req_i) && !pf_valid_q && !s1_valid_q &&
      !mshr_busy && !(|rsp_valid_q) && !(|flush_ack_q) && (flush_state_q == FlushIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_idle_reg
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign idle_o = idle_q;

endmodule
