// nj_l1_icache_mshr: miss entries and AXI refill of the L1 instruction cache.
//
// Cfg.L1MissEntries entries. A lookup that misses (miss_valid_i) merges its requester mask
// into the entry that holds its line, or allocates the lowest-numbered free entry; the
// cache grants a lookup only while lookup_allow_o is high, which guarantees a free entry.
// Each entry sends one AR (4-beat INCR burst of 64 bits, ID = entry index) from the AR
// register (bypassed in the allocation cycle when the register is free and nothing is
// queued), collects R beats into its line buffer (r_ready is always high), then requests
// the write cycle (wr_valid_o, from entry state flops only). The cache performs the write
// in that same cycle and grants no lookup. When s1 is empty in the write cycle (no hit
// response and no merge can come from it) and no entry responds, the entry answers through
// rsp_* (rsp_valid_o) in the write cycle itself, from its line buffer, and becomes free;
// otherwise it answers in the next cycle, when s1 is empty. The response goes to every
// requester in the mask. An SLVERR or DECERR beat makes the line an error line (wr_err_o,
// rsp_err_o); wr_pf_o marks a line no L0 asked for. Latency: AR register one cycle after
// allocation; write cycle and response one cycle after the last beat (one more when s1 was
// busy in the write cycle).
module nj_l1_icache_mshr
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = Cfg.NumHarts
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // lookup stage s1
    input  logic                           s1_valid_i,
    output logic                           lookup_allow_o,
    input  logic                           miss_valid_i,
    input  nj_line_addr_t                  miss_line_i,
    input  logic          [  NumPorts-1:0] miss_mask_i,
    output logic                           busy_o,
    // refill write, taken in the cycle it is presented
    output logic                           wr_valid_o,
    output nj_line_addr_t                  wr_line_o,
    output logic          [  LineBits-1:0] wr_data_o,
    output logic                           wr_err_o,
    output logic                           wr_pf_o,
    // response to the requesting L0 ports
    output logic                           rsp_valid_o,
    output nj_line_addr_t                  rsp_line_o,
    output logic          [  LineBits-1:0] rsp_data_o,
    output logic                           rsp_err_o,
    output logic          [  NumPorts-1:0] rsp_mask_o,
    // AXI read address and read data channels
    output logic                           ar_valid_o,
    output nj_axi_ax_t                     ar_o,
    input  logic                           ar_ready_i,
    input  logic                           r_valid_i,
    input  nj_axi_r_t                      r_i
);

  localparam int unsigned Entries = Cfg.L1MissEntries;
  localparam int unsigned EntryIdxWidth = nj_cfg_pkg::clog2_min1(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned BeatsPerLine = LineBits / AxiDataWidth;
  localparam int unsigned BeatWidth = $clog2(BeatsPerLine);
  localparam int unsigned LineLsb = $clog2(LineBytes);
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(AxiDataWidth / 8));
  localparam logic [3:0] ArCache = 4'b0010;  // normal, non-cacheable, modifiable
  localparam logic [2:0] ArProt = 3'b101;  // privileged, secure, instruction

  if ((Cfg.L1MissEntries < 1) || (Cfg.L1MissEntries > 8)) begin : gen_entries_check
    $error("nj_l1_icache_mshr: Cfg.L1MissEntries must be 1 to 8");
  end
  if (BeatsPerLine != 4) begin : gen_beats_check
    $error("nj_l1_icache_mshr: a line must be four AXI beats");
  end

  typedef enum logic [2:0] {
    MissFree     = 3'd0,
    MissArQueued = 3'd1,
    MissWaitR    = 3'd2,
    MissWrite    = 3'd3,
    MissRespond  = 3'd4
  } miss_state_e;

  miss_state_e                                  state_q   [Entries];
  miss_state_e                                  state_d   [Entries];
  nj_line_addr_t                                line_q    [Entries];
  logic          [      NumPorts-1:0]           mask_q    [Entries];
  logic          [      NumPorts-1:0]           mask_d    [Entries];
  logic          [     BeatWidth-1:0]           beat_q    [Entries];
  logic          [       Entries-1:0]           err_q;
  logic          [       Entries-1:0]           err_d;
  logic          [BeatsPerLine-1:0][AxiDataWidth-1:0] data_q[Entries];

  logic                                         ar_valid_q;
  nj_axi_ax_t                                   ar_q;

  // ---------------------------------------------------------------------------------------
  // Entry classes
  // ---------------------------------------------------------------------------------------
  logic [Entries-1:0] is_free;
  logic [Entries-1:0] is_queued;
  logic [Entries-1:0] is_write;
  logic [Entries-1:0] is_respond;
  logic [Entries-1:0] free_first;
  logic [Entries-1:0] queued_first;
  logic [Entries-1:0] write_first;
  logic [CountWidth-1:0] free_count;

  always_comb begin : proc_classes
    logic seen_free;
    logic seen_queued;
    logic seen_write;
    seen_free   = 1'b0;
    seen_queued = 1'b0;
    seen_write  = 1'b0;
    free_count  = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      is_free[e]      = (state_q[e] == MissFree);
      is_queued[e]    = (state_q[e] == MissArQueued);
      is_write[e]     = (state_q[e] == MissWrite);
      is_respond[e]   = (state_q[e] == MissRespond);
      free_first[e]   = is_free[e] && !seen_free;
      queued_first[e] = is_queued[e] && !seen_queued;
      write_first[e]  = is_write[e] && !seen_write;
      seen_free       = seen_free || is_free[e];
      seen_queued     = seen_queued || is_queued[e];
      seen_write      = seen_write || is_write[e];
      free_count      = free_count + CountWidth'(is_free[e]);
    end
  end

  // The write-cycle entry responds at once unless s1 holds a lookup (a hit response or a
  // merge into the entry is decided there in this cycle) or an entry responds already.
  logic rsp_in_write;

  assign rsp_in_write = (|is_write) && !s1_valid_i && !(|is_respond);

  // A lookup in s1 may claim one entry at the end of this cycle; a lookup granted now
  // reaches s1 in the next cycle and must still find one.
  assign lookup_allow_o = (free_count > CountWidth'(s1_valid_i));
  assign busy_o = !(&is_free);

  // ---------------------------------------------------------------------------------------
  // Merge or allocate
  // ---------------------------------------------------------------------------------------
  logic [Entries-1:0] merge_match;
  logic               merge;
  logic               alloc;

  always_comb begin : proc_merge_match
    for (int unsigned e = 0; e < Entries; e++) begin
      merge_match[e] = !is_free[e] && (line_q[e] == miss_line_i);
    end
  end

  assign merge = miss_valid_i && (|merge_match);
  assign alloc = miss_valid_i && !(|merge_match) && (|free_first);

  // ---------------------------------------------------------------------------------------
  // AR register
  // ---------------------------------------------------------------------------------------
  logic                     ar_free;
  logic                     ar_load_queued;
  logic                     ar_load_alloc;
  logic [EntryIdxWidth-1:0] queued_idx;
  logic [EntryIdxWidth-1:0] free_idx;
  nj_line_addr_t            queued_line;

  assign ar_free = !ar_valid_q || ar_ready_i;
  assign ar_load_queued = ar_free && (|queued_first);
  assign ar_load_alloc = ar_free && !(|queued_first) && alloc;

  always_comb begin : proc_ar_select
    queued_idx  = '0;
    free_idx    = '0;
    queued_line = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (queued_first[e]) begin
        queued_idx  = queued_idx | EntryIdxWidth'(e);
        queued_line = queued_line | line_q[e];
      end
      if (free_first[e]) begin
        free_idx = free_idx | EntryIdxWidth'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ar_valid_reg
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= ar_load_queued || ar_load_alloc;
    end
  end

  always_ff @(posedge clk_i) begin : proc_ar_reg
    if (ar_load_queued || ar_load_alloc) begin
      ar_q.id    <= AxiIdWidth'(ar_load_queued ? queued_idx : free_idx);
      ar_q.addr  <= {(ar_load_queued ? queued_line : miss_line_i), LineLsb'(0)};
      ar_q.len   <= BurstLen;
      ar_q.size  <= BurstSize;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock  <= 1'b0;
      ar_q.cache <= ArCache;
      ar_q.prot  <= ArProt;
      ar_q.qos   <= '0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // ---------------------------------------------------------------------------------------
  // R beats: the ID selects the entry; beats fill the line buffer in address order
  // ---------------------------------------------------------------------------------------
  logic [Entries-1:0] beat_take;

  always_comb begin : proc_beat_take
    for (int unsigned e = 0; e < Entries; e++) begin
      beat_take[e] = r_valid_i && (r_i.id == AxiIdWidth'(e)) && (state_q[e] == MissWaitR);
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_reg
    for (int unsigned e = 0; e < Entries; e++) begin
      if (beat_take[e]) begin
        data_q[e][beat_q[e]] <= r_i.data;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_state_next
    for (int unsigned e = 0; e < Entries; e++) begin
      state_d[e] = state_q[e];
      unique case (state_q[e])
        MissFree: begin
          if (alloc && free_first[e]) begin
            state_d[e] = ar_load_alloc ? MissWaitR : MissArQueued;
          end
        end
        MissArQueued: begin
          if (ar_load_queued && queued_first[e]) begin
            state_d[e] = MissWaitR;
          end
        end
        MissWaitR: begin
          if (beat_take[e] && r_i.last) begin
            state_d[e] = MissWrite;
          end
        end
        MissWrite: begin
          if (write_first[e]) begin
            state_d[e] = rsp_in_write ? MissFree : MissRespond;
          end
        end
        MissRespond: begin
          state_d[e] = MissFree;
        end
        default: begin
          state_d[e] = MissFree;
        end
      endcase
    end
  end

  always_comb begin : proc_mask_err_next
    for (int unsigned e = 0; e < Entries; e++) begin
      mask_d[e] = mask_q[e];
      err_d[e]  = err_q[e];
      if (alloc && free_first[e]) begin
        mask_d[e] = miss_mask_i;
        err_d[e]  = 1'b0;
      end else if (merge && merge_match[e]) begin
        mask_d[e] = mask_q[e] | miss_mask_i;
      end
      if (beat_take[e] && (r_i.resp != AxiRespOkay) && (r_i.resp != AxiRespExokay)) begin
        err_d[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state_reg
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        state_q[e] <= MissFree;
        mask_q[e]  <= '0;
        beat_q[e]  <= '0;
      end
      err_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        state_q[e] <= state_d[e];
        mask_q[e]  <= mask_d[e];
        if (alloc && free_first[e]) begin
          beat_q[e] <= '0;
        end else if (beat_take[e]) begin
          beat_q[e] <= beat_q[e] + 1'b1;
        end
      end
      err_q <= err_d;
    end
  end

  // The line address is only compared while the entry is not free.
  always_ff @(posedge clk_i) begin : proc_line_reg
    for (int unsigned e = 0; e < Entries; e++) begin
      if (alloc && free_first[e]) begin
        line_q[e] <= miss_line_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write cycle and response selection
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_outputs
    wr_line_o  = '0;
    wr_data_o  = '0;
    wr_err_o   = 1'b0;
    wr_pf_o    = 1'b0;
    rsp_line_o = '0;
    rsp_data_o = '0;
    rsp_err_o  = 1'b0;
    rsp_mask_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (write_first[e]) begin
        wr_line_o = wr_line_o | line_q[e];
        wr_data_o = wr_data_o | data_q[e];
        wr_err_o  = wr_err_o | err_q[e];
        // No L0 has asked for the line yet: it was brought in by a prefetch.
        wr_pf_o   = wr_pf_o | !(|mask_q[e]);
      end
      if (is_respond[e] || (rsp_in_write && write_first[e])) begin
        rsp_line_o = rsp_line_o | line_q[e];
        rsp_data_o = rsp_data_o | data_q[e];
        rsp_err_o  = rsp_err_o | err_q[e];
        rsp_mask_o = rsp_mask_o | mask_q[e];
      end
    end
  end

  assign wr_valid_o  = |is_write;
  assign rsp_valid_o = (|is_respond) || rsp_in_write;

endmodule
