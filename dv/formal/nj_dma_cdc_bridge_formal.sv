// nj_dma_cdc_bridge_formal: proof harness of nj_dma_cdc_bridge for SymbiYosys, two free clocks.
//
// clk_i and soc_clk_i are free (multiclock on); both domain resets come from one free pin
// through an nj_rst_sync each (asserted together at any time, as the AXI and integration
// chapters require; released on each clock); every bridge input is free (no interface rule
// assumed). Depth 8 and RDepth 16 as in nj_dma, DataWidth 512 or 128. GroupCrossing reads
// each nj_cdc_fifo as its contract model (dv/formal/models: what the cdc_fifo_* proofs prove)
// and proves nj_cdc_fifo_formal_props (PortFlags) per channel on the bridge's faces (no beat
// created or lost, order and payload of a tracked beat, flags back within four edges), so
// that the packing and every FIFO's clocks and resets are what is proved; lemmas equate the
// faces' auxiliary state with each model's. Data abstraction: first and last bit of every
// field the bridge packs (W, R), of AW and AR, all of B. GroupFlags, on the RTL FIFOs
// (synchronizers may resolve late) with no overflow or underflow assumed on each FIFO's ports
// (what the cdc_fifo_* proofs prove): face valids and readies equal to the flag flops each
// FIFO pushes and pops with, unchanged in steps with their clock low, valids low in reset and
// held until ready with a stable payload; lemmas on the pointers, the synchronizers and the
// flag flops. The flags' fan-in cones are checked structurally in the .sby script.
module nj_dma_cdc_bridge_formal #(
    parameter int unsigned DataWidth = 512,
    parameter int unsigned Group = 0
) (
    input logic                                  clk_i,
    input logic                                  soc_clk_i,
    input logic                                  rst_ni,
    // cluster face, driven by the DMA engines
    input logic                                  aw_valid_i,
    input nj_dma_pkg::nj_dma_ax_t                aw_i,
    input logic                                  w_valid_i,
    input logic                  [DataWidth-1:0] w_data_i,
    input logic                [DataWidth/8-1:0] w_strb_i,
    input logic                                  w_last_i,
    input logic                                  b_ready_i,
    input logic                                  ar_valid_i,
    input nj_dma_pkg::nj_dma_ax_t                ar_i,
    input logic                                  r_ready_i,
    // SoC face, driven by the AXI subordinate
    input logic                                  soc_aw_ready_i,
    input logic                                  soc_w_ready_i,
    input logic                                  soc_b_valid_i,
    input nj_dma_pkg::nj_dma_b_t                 soc_b_i,
    input logic                                  soc_ar_ready_i,
    input logic                                  soc_r_valid_i,
    input logic   [nj_dma_pkg::DmaIdWidth-1:0]   soc_r_id_i,
    input logic                  [DataWidth-1:0] soc_r_data_i,
    input nj_pkg::nj_axi_resp_e                  soc_r_resp_i,
    input logic                                  soc_r_last_i,
    // tracked beat: the first push of each channel with track_i high while none is tracked
    input logic                                  track_i
);

  localparam int unsigned GroupCrossing = 0;
  localparam int unsigned GroupFlags = 1;

  localparam int unsigned Depth = 8;
  localparam int unsigned RDepth = 16;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned AxBits = $bits(nj_dma_pkg::nj_dma_ax_t);
  localparam int unsigned IdWidth = nj_dma_pkg::DmaIdWidth;

  localparam int unsigned NumCh = 5;
  localparam int unsigned ChAw = 0;
  localparam int unsigned ChW = 1;
  localparam int unsigned ChAr = 2;
  localparam int unsigned ChB = 3;
  localparam int unsigned ChR = 4;

  // Payload bits the properties see, per channel (zero-extended to SeenWidth).
  localparam int unsigned SeenWidth = 7;

  typedef logic [SeenWidth-1:0] seen_t;

  if (Group > GroupFlags) begin : gen_group_check
    $error("nj_dma_cdc_bridge_formal: Group must be GroupCrossing (0) or GroupFlags (1)");
  end

  logic                   rst_n;
  logic                   soc_rst_n;

  logic                   aw_ready_o;
  logic                   w_ready_o;
  logic                   b_valid_o;
  nj_dma_pkg::nj_dma_b_t  b_o;
  logic                   ar_ready_o;
  logic                   r_valid_o;
  logic [  IdWidth-1:0]   r_id_o;
  logic [DataWidth-1:0]   r_data_o;
  nj_pkg::nj_axi_resp_e   r_resp_o;
  logic                   r_last_o;
  logic                   soc_aw_valid_o;
  nj_dma_pkg::nj_dma_ax_t soc_aw_o;
  logic                   soc_w_valid_o;
  logic [DataWidth-1:0]   soc_w_data_o;
  logic [StrbWidth-1:0]   soc_w_strb_o;
  logic                   soc_w_last_o;
  logic                   soc_b_ready_o;
  logic                   soc_ar_valid_o;
  nj_dma_pkg::nj_dma_ax_t soc_ar_o;
  logic                   soc_r_ready_o;

  nj_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (rst_n)
  );

  nj_rst_sync u_soc_rst_sync (
      .clk_i    (soc_clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (soc_rst_n)
  );

  nj_dma_cdc_bridge #(
      .DataWidth(DataWidth),
      .Depth    (Depth),
      .RDepth   (RDepth)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .aw_valid_i    (aw_valid_i),
      .aw_ready_o    (aw_ready_o),
      .aw_i          (aw_i),
      .w_valid_i     (w_valid_i),
      .w_ready_o     (w_ready_o),
      .w_data_i      (w_data_i),
      .w_strb_i      (w_strb_i),
      .w_last_i      (w_last_i),
      .b_valid_o     (b_valid_o),
      .b_ready_i     (b_ready_i),
      .b_o           (b_o),
      .ar_valid_i    (ar_valid_i),
      .ar_ready_o    (ar_ready_o),
      .ar_i          (ar_i),
      .r_valid_o     (r_valid_o),
      .r_ready_i     (r_ready_i),
      .r_id_o        (r_id_o),
      .r_data_o      (r_data_o),
      .r_resp_o      (r_resp_o),
      .r_last_o      (r_last_o),
      .soc_clk_i     (soc_clk_i),
      .soc_rst_ni    (soc_rst_n),
      .soc_aw_valid_o(soc_aw_valid_o),
      .soc_aw_ready_i(soc_aw_ready_i),
      .soc_aw_o      (soc_aw_o),
      .soc_w_valid_o (soc_w_valid_o),
      .soc_w_ready_i (soc_w_ready_i),
      .soc_w_data_o  (soc_w_data_o),
      .soc_w_strb_o  (soc_w_strb_o),
      .soc_w_last_o  (soc_w_last_o),
      .soc_b_valid_i (soc_b_valid_i),
      .soc_b_ready_o (soc_b_ready_o),
      .soc_b_i       (soc_b_i),
      .soc_ar_valid_o(soc_ar_valid_o),
      .soc_ar_ready_i(soc_ar_ready_i),
      .soc_ar_o      (soc_ar_o),
      .soc_r_valid_i (soc_r_valid_i),
      .soc_r_ready_o (soc_r_ready_o),
      .soc_r_id_i    (soc_r_id_i),
      .soc_r_data_i  (soc_r_data_i),
      .soc_r_resp_i  (soc_r_resp_i),
      .soc_r_last_i  (soc_r_last_i)
  );

  // ---------------------------------------------------------------------------------------
  // The five channels as two faces each: source face (the side that pushes), destination
  // face (the side that pops), with the clock and reset the AXI chapter gives each face
  // ---------------------------------------------------------------------------------------
  logic  [NumCh-1:0] ch_src_clk;
  logic  [NumCh-1:0] ch_src_rst_n;
  logic  [NumCh-1:0] ch_src_valid;
  logic  [NumCh-1:0] ch_src_ready;
  seen_t [NumCh-1:0] ch_src_seen;
  logic  [NumCh-1:0] ch_dst_clk;
  logic  [NumCh-1:0] ch_dst_rst_n;
  logic  [NumCh-1:0] ch_dst_valid;
  logic  [NumCh-1:0] ch_dst_ready;
  seen_t [NumCh-1:0] ch_dst_seen;

  // AW, W, AR: cluster face to SoC face
  assign ch_src_clk[ChAw] = clk_i;
  assign ch_src_rst_n[ChAw] = rst_n;
  assign ch_src_valid[ChAw] = aw_valid_i;
  assign ch_src_ready[ChAw] = aw_ready_o;
  assign ch_src_seen[ChAw] = seen_t'({aw_i[AxBits-1], aw_i[0]});
  assign ch_dst_clk[ChAw] = soc_clk_i;
  assign ch_dst_rst_n[ChAw] = soc_rst_n;
  assign ch_dst_valid[ChAw] = soc_aw_valid_o;
  assign ch_dst_ready[ChAw] = soc_aw_ready_i;
  assign ch_dst_seen[ChAw] = seen_t'({soc_aw_o[AxBits-1], soc_aw_o[0]});

  assign ch_src_clk[ChW] = clk_i;
  assign ch_src_rst_n[ChW] = rst_n;
  assign ch_src_valid[ChW] = w_valid_i;
  assign ch_src_ready[ChW] = w_ready_o;
  assign ch_src_seen[ChW] = seen_t'({w_data_i[DataWidth-1], w_data_i[0],
                                     w_strb_i[StrbWidth-1], w_strb_i[0], w_last_i});
  assign ch_dst_clk[ChW] = soc_clk_i;
  assign ch_dst_rst_n[ChW] = soc_rst_n;
  assign ch_dst_valid[ChW] = soc_w_valid_o;
  assign ch_dst_ready[ChW] = soc_w_ready_i;
  assign ch_dst_seen[ChW] = seen_t'({soc_w_data_o[DataWidth-1], soc_w_data_o[0],
                                     soc_w_strb_o[StrbWidth-1], soc_w_strb_o[0],
                                     soc_w_last_o});

  assign ch_src_clk[ChAr] = clk_i;
  assign ch_src_rst_n[ChAr] = rst_n;
  assign ch_src_valid[ChAr] = ar_valid_i;
  assign ch_src_ready[ChAr] = ar_ready_o;
  assign ch_src_seen[ChAr] = seen_t'({ar_i[AxBits-1], ar_i[0]});
  assign ch_dst_clk[ChAr] = soc_clk_i;
  assign ch_dst_rst_n[ChAr] = soc_rst_n;
  assign ch_dst_valid[ChAr] = soc_ar_valid_o;
  assign ch_dst_ready[ChAr] = soc_ar_ready_i;
  assign ch_dst_seen[ChAr] = seen_t'({soc_ar_o[AxBits-1], soc_ar_o[0]});

  // B, R: SoC face to cluster face
  assign ch_src_clk[ChB] = soc_clk_i;
  assign ch_src_rst_n[ChB] = soc_rst_n;
  assign ch_src_valid[ChB] = soc_b_valid_i;
  assign ch_src_ready[ChB] = soc_b_ready_o;
  assign ch_src_seen[ChB] = seen_t'(soc_b_i);
  assign ch_dst_clk[ChB] = clk_i;
  assign ch_dst_rst_n[ChB] = rst_n;
  assign ch_dst_valid[ChB] = b_valid_o;
  assign ch_dst_ready[ChB] = b_ready_i;
  assign ch_dst_seen[ChB] = seen_t'(b_o);

  assign ch_src_clk[ChR] = soc_clk_i;
  assign ch_src_rst_n[ChR] = soc_rst_n;
  assign ch_src_valid[ChR] = soc_r_valid_i;
  assign ch_src_ready[ChR] = soc_r_ready_o;
  assign ch_src_seen[ChR] = {soc_r_id_i[IdWidth-1], soc_r_id_i[0], soc_r_data_i[DataWidth-1],
                             soc_r_data_i[0], soc_r_resp_i[1], soc_r_resp_i[0], soc_r_last_i};
  assign ch_dst_clk[ChR] = clk_i;
  assign ch_dst_rst_n[ChR] = rst_n;
  assign ch_dst_valid[ChR] = r_valid_o;
  assign ch_dst_ready[ChR] = r_ready_i;
  assign ch_dst_seen[ChR] = {r_id_o[IdWidth-1], r_id_o[0], r_data_o[DataWidth-1], r_data_o[0],
                             r_resp_o[1], r_resp_o[0], r_last_o};

  // ---------------------------------------------------------------------------------------
  // GroupCrossing: the crossing properties per channel on the bridge's faces
  // ---------------------------------------------------------------------------------------
  if (Group == GroupCrossing) begin : gen_crossing
    // Auxiliary state of each contract model (hierarchical references) and the payload bits
    // of its tracked element that the properties see, taken by field name (edge ages up to
    // SyncEdges 4 of PortFlags in 3 bits).
    typedef struct packed {
      logic [4:0] push_cnt;
      logic [4:0] pop_cnt;
      logic       track_set;
      logic       track_clr;
      logic [4:0] track_num;
      logic [2:0] track_age;
      logic [4:0] pop_seen;
      logic [2:0] pop_age;
    } aux_t;

    aux_t  [NumCh-1:0] fifo_aux;
    seen_t [NumCh-1:0] fifo_track_seen;
    logic  [NumCh-1:0] fifo_tracking;

    `define NJ_DMA_CDC_FIFO_AUX(ch, fifo) \
      assign fifo_aux[ch] = '{ \
          push_cnt:  5'(u_dut.fifo.push_cnt_q), \
          pop_cnt:   5'(u_dut.fifo.pop_cnt_q), \
          track_set: u_dut.fifo.track_set_q, \
          track_clr: u_dut.fifo.track_clr_q, \
          track_num: 5'(u_dut.fifo.track_num_q), \
          track_age: 3'(u_dut.fifo.track_age_q), \
          pop_seen:  5'(u_dut.fifo.pop_seen_q), \
          pop_age:   3'(u_dut.fifo.pop_age_q)}; \
      assign fifo_tracking[ch] = u_dut.fifo.tracking;

    `NJ_DMA_CDC_FIFO_AUX(ChAw, u_aw_fifo)
    `NJ_DMA_CDC_FIFO_AUX(ChW, u_w_fifo)
    `NJ_DMA_CDC_FIFO_AUX(ChAr, u_ar_fifo)
    `NJ_DMA_CDC_FIFO_AUX(ChB, u_b_fifo)
    `NJ_DMA_CDC_FIFO_AUX(ChR, u_r_fifo)
    `undef NJ_DMA_CDC_FIFO_AUX

    assign fifo_track_seen[ChAw] = seen_t'({u_dut.u_aw_fifo.track_data_q[AxBits-1],
                                            u_dut.u_aw_fifo.track_data_q[0]});
    assign fifo_track_seen[ChW] = seen_t'({u_dut.u_w_fifo.track_data_q.data[DataWidth-1],
                                           u_dut.u_w_fifo.track_data_q.data[0],
                                           u_dut.u_w_fifo.track_data_q.strb[StrbWidth-1],
                                           u_dut.u_w_fifo.track_data_q.strb[0],
                                           u_dut.u_w_fifo.track_data_q.last});
    assign fifo_track_seen[ChAr] = seen_t'({u_dut.u_ar_fifo.track_data_q[AxBits-1],
                                            u_dut.u_ar_fifo.track_data_q[0]});
    assign fifo_track_seen[ChB] = seen_t'(u_dut.u_b_fifo.track_data_q);
    assign fifo_track_seen[ChR] = {u_dut.u_r_fifo.track_data_q.id[IdWidth-1],
                                   u_dut.u_r_fifo.track_data_q.id[0],
                                   u_dut.u_r_fifo.track_data_q.data[DataWidth-1],
                                   u_dut.u_r_fifo.track_data_q.data[0],
                                   u_dut.u_r_fifo.track_data_q.resp[1],
                                   u_dut.u_r_fifo.track_data_q.resp[0],
                                   u_dut.u_r_fifo.track_data_q.last};

    for (genvar c = 0; c < NumCh; c++) begin : gen_ch
      localparam int unsigned ChAddrWidth = (c == ChR) ? $clog2(RDepth) : $clog2(Depth);

      aux_t face_aux;

      // Lemmas: the properties' auxiliary state on the bridge's faces is the contract model's
      // on the FIFO's ports (same handshakes, clocks and resets), the tracked element too.
      assign face_aux = '{
              push_cnt: 5'(u_props.push_cnt_q),
              pop_cnt: 5'(u_props.pop_cnt_q),
              track_set: u_props.track_set_q,
              track_clr: u_props.track_clr_q,
              track_num: 5'(u_props.track_num_q),
              track_age: 3'(u_props.track_age_q),
              pop_seen: 5'(u_props.pop_seen_q),
              pop_age: 3'(u_props.pop_age_q)
          };

      always_comb begin : proc_lemma
        assert (face_aux == fifo_aux[c]);
        if (fifo_tracking[c]) assert (u_props.track_data_q == fifo_track_seen[c]);
      end

      nj_cdc_fifo_formal_props #(
          .data_t   (seen_t),
          .AddrWidth(ChAddrWidth),
          .PortFlags(1'b1)
      ) u_props (
          .src_clk_i  (ch_src_clk[c]),
          .src_rst_ni (ch_src_rst_n[c]),
          .src_valid_i(ch_src_valid[c]),
          .src_ready_o(ch_src_ready[c]),
          .src_data_i (ch_src_seen[c]),
          .dst_clk_i  (ch_dst_clk[c]),
          .dst_rst_ni (ch_dst_rst_n[c]),
          .dst_valid_o(ch_dst_valid[c]),
          .dst_ready_i(ch_dst_ready[c]),
          .dst_data_o (ch_dst_seen[c]),
          .track_i    (track_i)
      );
    end
  end

  // ---------------------------------------------------------------------------------------
  // GroupFlags: face flags of the RTL FIFOs
  // ---------------------------------------------------------------------------------------
  if (Group == GroupFlags) begin : gen_flags
    // Clocks, resets, pointers, synchronized pointers, flag flops, internal push and pop and
    // port handshakes of each RTL FIFO (hierarchical references; 5 bits hold the widest
    // pointer, RDepth 16).
    typedef logic [4:0] ptr_t;

    logic [NumCh-1:0] fifo_src_clk;
    logic [NumCh-1:0] fifo_src_rst_n;
    logic [NumCh-1:0] fifo_dst_clk;
    logic [NumCh-1:0] fifo_dst_rst_n;

    ptr_t [NumCh-1:0] fifo_wr_bin;
    ptr_t [NumCh-1:0] fifo_wr_gray;
    ptr_t [NumCh-1:0] fifo_rd_bin;
    ptr_t [NumCh-1:0] fifo_rd_gray;
    ptr_t [NumCh-1:0] fifo_wr_sync1;
    ptr_t [NumCh-1:0] fifo_wr_sync2;
    ptr_t [NumCh-1:0] fifo_rd_sync2;
    logic [NumCh-1:0] fifo_ready_q;
    logic [NumCh-1:0] fifo_valid_q;
    logic [NumCh-1:0] fifo_push_int;
    logic [NumCh-1:0] fifo_pop_int;
    logic [NumCh-1:0] fifo_push;
    logic [NumCh-1:0] fifo_pop;
    logic [NumCh-1:0] fifo_dst_valid;

    `define NJ_DMA_CDC_FIFO_INT(ch, fifo, addr_width) \
      assign fifo_src_clk[ch] = u_dut.fifo.src_clk_i; \
      assign fifo_src_rst_n[ch] = u_dut.fifo.src_rst_ni; \
      assign fifo_dst_clk[ch] = u_dut.fifo.dst_clk_i; \
      assign fifo_dst_rst_n[ch] = u_dut.fifo.dst_rst_ni; \
      assign fifo_wr_bin[ch] = ptr_t'(u_dut.fifo.src_wr_bin_q); \
      assign fifo_wr_gray[ch] = ptr_t'(u_dut.fifo.src_wr_gray_q); \
      assign fifo_rd_bin[ch] = ptr_t'(u_dut.fifo.dst_rd_bin_q); \
      assign fifo_rd_gray[ch] = ptr_t'(u_dut.fifo.dst_rd_gray_q); \
      for (genvar b = 0; b < 5; b++) begin : gen_``fifo``_sync \
        if (b <= addr_width) begin : gen_bit \
          assign fifo_wr_sync1[ch][b] = u_dut.fifo.gen_wr_ptr_sync[b].u_sync.sync_q[0]; \
          assign fifo_wr_sync2[ch][b] = u_dut.fifo.gen_wr_ptr_sync[b].u_sync.sync_q[1]; \
          assign fifo_rd_sync2[ch][b] = u_dut.fifo.gen_rd_ptr_sync[b].u_sync.sync_q[1]; \
        end else begin : gen_pad \
          assign fifo_wr_sync1[ch][b] = 1'b0; \
          assign fifo_wr_sync2[ch][b] = 1'b0; \
          assign fifo_rd_sync2[ch][b] = 1'b0; \
        end \
      end \
      assign fifo_ready_q[ch] = u_dut.fifo.gen_src_ready_reg.src_ready_q; \
      assign fifo_valid_q[ch] = u_dut.fifo.gen_dst_valid_reg.dst_valid_q; \
      assign fifo_push_int[ch] = u_dut.fifo.src_push; \
      assign fifo_pop_int[ch] = u_dut.fifo.dst_pop; \
      assign fifo_push[ch] = u_dut.fifo.src_valid_i && u_dut.fifo.src_ready_o; \
      assign fifo_pop[ch] = u_dut.fifo.dst_valid_o && u_dut.fifo.dst_ready_i; \
      assign fifo_dst_valid[ch] = u_dut.fifo.dst_valid_o;

    `NJ_DMA_CDC_FIFO_INT(ChAw, u_aw_fifo, 3)
    `NJ_DMA_CDC_FIFO_INT(ChW, u_w_fifo, 3)
    `NJ_DMA_CDC_FIFO_INT(ChAr, u_ar_fifo, 3)
    `NJ_DMA_CDC_FIFO_INT(ChB, u_b_fifo, 3)
    `NJ_DMA_CDC_FIFO_INT(ChR, u_r_fifo, 4)
    `undef NJ_DMA_CDC_FIFO_INT

    // Every face flag, and its one-step-earlier value by a free choice
    // (nj_formal_meta_sample: the same as now unless the flag just changed; asserting
    // equality to the present value for every choice asserts that it did not change).
    logic [NumCh-1:0] src_ready_step;
    logic [NumCh-1:0] dst_valid_step;

    for (genvar c = 0; c < NumCh; c++) begin : gen_ch
      localparam int unsigned A = (c == ChR) ? $clog2(RDepth) : $clog2(Depth);
      localparam int unsigned ChDepth = 1 << A;

      typedef logic [A:0] cnt_t;

      // Pushes and pops on the FIFO's ports, on its clocks and resets (the contract's counts).
      cnt_t push_cnt_q;
      cnt_t pop_cnt_q;
      cnt_t level;
      cnt_t wr_bin;
      cnt_t rd_bin;
      cnt_t wr_sync1_bin;
      cnt_t wr_sync2_bin;
      cnt_t wr_sync_last_q;
      cnt_t wr_sync_last_bin;
      cnt_t rd_sync_last_q;
      logic dst_wait_q;
      seen_t dst_seen_q;

      function automatic cnt_t gray_of(cnt_t bin);
        return bin ^ (bin >> 1);
      endfunction

      // The FIFO's full compare: one lap ahead, the two top gray bits differ, the rest equal.
      function automatic logic is_full(cnt_t wr_gray, cnt_t rd_gray);
        return wr_gray == {~rd_gray[A:A-1], rd_gray[A-2:0]};
      endfunction

      function automatic cnt_t bin_of(cnt_t gray);
        cnt_t bin;
        for (int i = A; i >= 0; i--) begin
          bin[i] = (i == A) ? gray[i] : (bin[i+1] ^ gray[i]);
        end
        return bin;
      endfunction

      always_ff @(posedge fifo_src_clk[c] or negedge fifo_src_rst_n[c]) begin : proc_push_cnt
        if (!fifo_src_rst_n[c]) begin
          push_cnt_q <= '0;
        end else if (fifo_push[c]) begin
          push_cnt_q <= push_cnt_q + 1'b1;
        end
      end

      always_ff @(posedge fifo_dst_clk[c] or negedge fifo_dst_rst_n[c]) begin : proc_pop_cnt
        if (!fifo_dst_rst_n[c]) begin
          pop_cnt_q <= '0;
        end else if (fifo_pop[c]) begin
          pop_cnt_q <= pop_cnt_q + 1'b1;
        end
      end

      // The synchronized pointer each flag flop compared at its last edge (gray code): the
      // read pointer's last stage on the source clock, the write pointer's on the
      // destination clock.
      always_ff @(posedge fifo_src_clk[c] or negedge fifo_src_rst_n[c]) begin : proc_rd_sync_last
        if (!fifo_src_rst_n[c]) begin
          rd_sync_last_q <= '0;
        end else begin
          rd_sync_last_q <= cnt_t'(fifo_rd_sync2[c]);
        end
      end

      always_ff @(posedge fifo_dst_clk[c] or negedge fifo_dst_rst_n[c]) begin : proc_wr_sync_last
        if (!fifo_dst_rst_n[c]) begin
          wr_sync_last_q <= '0;
        end else begin
          wr_sync_last_q <= cnt_t'(fifo_wr_sync2[c]);
        end
      end

      // Presented and not taken at the last edge of the destination face.
      always_ff @(posedge ch_dst_clk[c] or negedge ch_dst_rst_n[c]) begin : proc_dst_wait
        if (!ch_dst_rst_n[c]) begin
          dst_wait_q <= 1'b0;
        end else begin
          dst_wait_q <= ch_dst_valid[c] && !ch_dst_ready[c];
        end
      end

      always_ff @(posedge ch_dst_clk[c]) begin : proc_dst_seen
        if (ch_dst_valid[c] && !ch_dst_ready[c]) begin
          dst_seen_q <= ch_dst_seen[c];
        end
      end

      assign level = push_cnt_q - pop_cnt_q;
      assign wr_bin = cnt_t'(fifo_wr_bin[c]);
      assign rd_bin = cnt_t'(fifo_rd_bin[c]);
      assign wr_sync1_bin = bin_of(cnt_t'(fifo_wr_sync1[c]));
      assign wr_sync2_bin = bin_of(cnt_t'(fifo_wr_sync2[c]));
      assign wr_sync_last_bin = bin_of(wr_sync_last_q);

      nj_formal_meta_sample u_src_ready_step (
          .d_i(ch_src_ready[c]),
          .q_o(src_ready_step[c])
      );

      nj_formal_meta_sample u_dst_valid_step (
          .d_i(ch_dst_valid[c]),
          .q_o(dst_valid_step[c])
      );

      // What the cdc_fifo_* proofs prove of every nj_cdc_fifo (nj_cdc_fifo_formal_props):
      // no overflow, no underflow, assumed on this FIFO's ports.
      always_comb begin : proc_contract
        if (fifo_src_rst_n[c] && fifo_dst_rst_n[c]) begin
          assume (level <= cnt_t'(ChDepth));
          if (fifo_dst_valid[c]) assume (level != '0);
        end
      end

      always_comb begin : proc_assert
        // The face flags are the flag flops the FIFO pushes and pops with, and its push and
        // pop are the face handshakes.
        assert (ch_src_ready[c] == fifo_ready_q[c]);
        assert (ch_dst_valid[c] == fifo_valid_q[c]);
        assert (fifo_push_int[c] == (ch_src_valid[c] && ch_src_ready[c]));
        assert (fifo_pop_int[c] == (ch_dst_valid[c] && ch_dst_ready[c]));
        // Each face flag changes only in a step in which its own clock is high (or its
        // domain's reset falls): other-domain edges and input changes come in every step.
        if (ch_src_rst_n[c] && !ch_src_clk[c]) assert (src_ready_step[c] == ch_src_ready[c]);
        if (ch_dst_rst_n[c] && !ch_dst_clk[c]) assert (dst_valid_step[c] == ch_dst_valid[c]);
        // Destination valid low in its face's reset, and held until ready with the payload
        // of the edge it was not taken at (AXI4), in every step, as the storage the payload
        // is read from is written on the other clock.
        if (!ch_dst_rst_n[c]) assert (!ch_dst_valid[c]);
        if (ch_dst_rst_n[c] && dst_wait_q) begin
          assert (ch_dst_valid[c]);
          assert (ch_dst_seen[c] == dst_seen_q);
        end
      end

      // Lemmas: each domain's gray pointer follows its binary pointer, which counts the port
      // handshakes; each flag flop holds its compare of the own pointer against the
      // synchronized one of its last edge; that write pointer and the synchronized write
      // pointer's two stages lie, in that order, between the read pointer and the write
      // pointer (distances from the read pointer modulo the pointer range).
      always_comb begin : proc_lemma
        assert (cnt_t'(fifo_wr_gray[c]) == gray_of(wr_bin));
        assert (cnt_t'(fifo_rd_gray[c]) == gray_of(rd_bin));
        assert (wr_bin == push_cnt_q);
        assert (rd_bin == pop_cnt_q);
        assert (fifo_ready_q[c] == !is_full(gray_of(wr_bin), rd_sync_last_q));
        assert (fifo_valid_q[c] == (gray_of(rd_bin) != wr_sync_last_q));
        assert (cnt_t'(wr_sync_last_bin - rd_bin) <= cnt_t'(wr_sync2_bin - rd_bin));
        assert (cnt_t'(wr_sync2_bin - rd_bin) <= cnt_t'(wr_sync1_bin - rd_bin));
        assert (cnt_t'(wr_sync1_bin - rd_bin) <= cnt_t'(wr_bin - rd_bin));
        // While the source is in reset (after a reset of both, the destination released
        // first) the destination has nothing to pop.
        if (!fifo_src_rst_n[c]) assert (rd_bin == '0);
      end

      always_comb begin : proc_cover
        if (rst_n && soc_rst_n) begin
          cover (!ch_src_ready[c]);
          cover (dst_wait_q && ch_dst_valid[c]);
        end
      end
    end
  end

  // Lemma: each reset synchronizer releases by shifting ones in, so its output stage is high
  // only with its first stage high (a reset never rises in one domain and falls in it alone).
  always_comb begin : proc_rst_lemma
    assert (!u_rst_sync.u_sync.sync_q[1] || u_rst_sync.u_sync.sync_q[0]);
    assert (!u_soc_rst_sync.u_sync.sync_q[1] || u_soc_rst_sync.u_sync.sync_q[0]);
  end

  // The reset pin is low until the first cluster clock edge.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
