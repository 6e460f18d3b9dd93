// nj_stream_idx: indirect element pipeline of a stream unit.
//
// Walk: the address generator's index address is checked (TCDM window, alignment to the
// index size) and compared with the previous index's word; a new word needs an index fetch
// (fetch_valid_o, taken by the unit with fetch_take_i into a request queue), and the
// index's descriptor enters the element queue. Unpack: the head descriptor with its word
// (the index word buffer's head for a new word, which then moves into the current-word
// register; else the current word) gives the index, shifted left by SHIFT, into the unpack
// register. Add: data_base + (index << SHIFT) in 40 bits into the element address register
// (address and overflow), which the unit checks and loads into its request queue
// (elem_take_i). Latency: an element leaves three cycles after its index word arrives at
// the earliest (two with WordBypass); one element per cycle. Index words arrive in fetch
// order (word_valid_i, into a buffer with room reserved by the unit's index credits; with
// WordBypass a word that finds it empty is unpacked at once). A configuration error (bad
// index address, or job_cfg_err_i at the first index) makes an erroneous element; a read
// job's walk stops there (walk_stop_o), a write job's later indices are all erroneous.
// flush_i empties the queue, the buffer and the stages.
module nj_stream_idx #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    // A word that arrives while the index word buffer is empty is unpacked in its arrival
    // cycle (the buffer falls through), one cycle earlier than from the buffer.
    parameter bit WordBypass = 1'b0,
    // Cycles from the walk of a new word's first index to its word at the unpack stage (the
    // walk cycle with a full queue, fetch, request, grant, two response stages, buffer; one
    // fewer with WordBypass): the queue covers them at one element per cycle whatever the
    // index size.
    localparam int unsigned IdxFetchCycles = 6,
    localparam int unsigned ElemQueue = (2 * Cfg.StreamFifoDepth > IdxFetchCycles) ?
                                        2 * Cfg.StreamFifoDepth : IdxFetchCycles,
    localparam int unsigned IdxWords = Cfg.StreamFifoDepth,
    localparam int unsigned WordCntWidth = $clog2(IdxWords + 1),
    localparam int unsigned QueueCntWidth = $clog2(ElemQueue + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    // running job
    input  logic                    job_load_i,
    input  logic                    job_write_i,
    input  logic                    job_cfg_err_i,
    input  logic [1:0]              idx_size_i,
    input  logic [2:0]              idx_shift_i,
    input  logic [31:0]             data_base_i,
    // walk (address generator)
    input  logic                    walk_valid_i,
    input  logic [31:0]             walk_addr_i,
    output logic                    walk_step_o,
    output logic                    walk_stop_o,
    // index fetches
    input  logic                    idx_credit_ok_i,
    output logic                    fetch_valid_o,
    output logic [15:0]             fetch_word_o,
    input  logic                    fetch_take_i,
    // index words
    input  logic                    word_valid_i,
    input  logic [63:0]             word_data_i,
    input  logic                    word_err_i,
    output logic                    word_pop_o,
    output logic [WordCntWidth-1:0] word_count_o,
    output logic [QueueCntWidth-1:0] queue_count_o,
    // elements
    output logic                    elem_valid_o,
    output logic [31:0]             elem_addr_o,
    output logic                    elem_bad_o,
    output logic                    elem_cfg_err_o,
    input  logic                    elem_take_i,
    // state
    output logic                    empty_o,
    output logic                    busy_next_o
);

  localparam logic [11:0] WindowTag = Cfg.ClusterBase[31:20];
  localparam logic [19:0] TcdmLimit = 20'(Cfg.TcdmBytes);
  // IDX_SIZE encodings.
  localparam logic [1:0] IdxSize8 = 2'd0;
  localparam logic [1:0] IdxSize16 = 2'd1;

  if (IdxWords < 1 || ElemQueue < 2) begin : gen_depth_check
    $error("nj_stream_idx: StreamFifoDepth must be at least 1");
  end

  typedef struct packed {
    logic [2:0] offset;    // byte of the index in its word
    logic       new_word;  // first index of a fetched word: takes the buffer's head
    logic       cfg_err;   // configuration error: no word, erroneous element
  } desc_t;

  typedef struct packed {
    logic [63:0] data;
    logic        err;
  } word_t;

  // Walk.
  logic                     idx_bad;
  logic                     new_word;
  logic                     queue_room;
  logic                     walk_step;
  logic [15:0]              last_word_q;
  logic                     last_word_valid_q;
  logic                     job_err_q;
  desc_t                    desc_push;
  // Element queue and word buffer.
  logic                     queue_valid;
  desc_t                    queue_head;
  logic [QueueCntWidth-1:0] queue_count;
  logic                     queue_pop;
  logic [QueueCntWidth-1:0] queue_count_d;
  logic                     word_head_valid;
  word_t                    word_head;
  word_t                    cur_word_q;
  // Unpack.
  logic                     need_word;
  logic                     unpack_fire;
  word_t                    word_sel;
  logic [31:0]              word_shifted;
  logic                     word_room;
  logic [31:0]              index;
  logic [38:0]              index_shifted;
  logic                     u_valid_q;
  logic                     u_valid_d;
  logic [38:0]              u_shifted_q;
  logic                     u_err_q;
  logic                     u_cfg_q;
  logic                     u_ready;
  // Add.
  logic [39:0]              sum;
  logic                     a_valid_q;
  logic                     a_valid_d;
  logic [31:0]              a_addr_q;
  logic                     a_ovf_q;
  logic                     a_err_q;
  logic                     a_cfg_q;
  logic                     a_ready;

  // -------------------------------------------------------------------------------------
  // Walk: index address check, word tracking, fetch request, descriptor.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_idx_check
    idx_bad = (walk_addr_i[31:20] != WindowTag) || (walk_addr_i[19:0] >= TcdmLimit);
    if (idx_size_i == IdxSize16) begin
      idx_bad = idx_bad || walk_addr_i[0];
    end else if (idx_size_i != IdxSize8) begin
      idx_bad = idx_bad || (walk_addr_i[1:0] != 2'b00);
    end
    idx_bad = idx_bad || job_err_q || (job_cfg_err_i && !last_word_valid_q);
  end

  assign new_word = !last_word_valid_q || (walk_addr_i[18:3] != last_word_q);
  assign fetch_valid_o = walk_valid_i && !idx_bad && new_word && queue_room && idx_credit_ok_i &&
                         !flush_i;
  assign fetch_word_o = walk_addr_i[18:3];
  assign walk_step = walk_valid_i && queue_room && !flush_i &&
                     (idx_bad || !new_word || fetch_take_i);
  assign walk_step_o = walk_step;
  assign walk_stop_o = walk_step && idx_bad && !job_write_i;

  always_comb begin : proc_desc
    desc_push.offset = walk_addr_i[2:0];
    desc_push.new_word = new_word && !idx_bad;
    desc_push.cfg_err = idx_bad;
  end

  // The configuration error of a launch applies to its first index; last_word_valid_q is
  // set by the first good index, so it also marks "past the first index" for that check.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_walk_ctrl
    if (!rst_ni) begin
      last_word_valid_q <= 1'b0;
      job_err_q <= 1'b0;
    end else if (job_load_i || flush_i) begin
      last_word_valid_q <= 1'b0;
      job_err_q <= 1'b0;
    end else if (walk_step) begin
      if (idx_bad) begin
        job_err_q <= 1'b1;
      end else begin
        last_word_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_walk_data
    if (walk_step && !idx_bad) begin
      last_word_q <= walk_addr_i[18:3];
    end
  end

  nj_fifo #(
      .data_t(desc_t),
      .Depth (ElemQueue)
  ) u_elem_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(walk_step),
      .push_ready_o(queue_room),
      .push_data_i (desc_push),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queue_count)
  );

  nj_fifo #(
      .data_t     (word_t),
      .Depth      (IdxWords),
      .FallThrough(WordBypass)
  ) u_word_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(word_valid_i),
      .push_ready_o(word_room),
      .push_data_i ('{data: word_data_i, err: word_err_i}),
      .pop_valid_o (word_head_valid),
      .pop_ready_i (word_pop_o),
      .pop_data_o  (word_head),
      .count_o     (word_count_o)
  );

  // -------------------------------------------------------------------------------------
  // Unpack: index select by offset and size, shift, into the unpack register.
  // -------------------------------------------------------------------------------------
  assign need_word = queue_head.new_word;
  assign u_ready = !u_valid_q || a_ready;
  assign unpack_fire = queue_valid && (!need_word || word_head_valid) && u_ready && !flush_i;
  assign queue_pop = unpack_fire;
  assign word_pop_o = unpack_fire && need_word;
  assign word_sel = need_word ? word_head : cur_word_q;
  assign word_shifted = 32'(word_sel.data >> {queue_head.offset, 3'b000});

  always_comb begin : proc_index
    if (idx_size_i == IdxSize8) begin
      index = {24'h0, word_shifted[7:0]};
    end else if (idx_size_i == IdxSize16) begin
      index = {16'h0, word_shifted[15:0]};
    end else begin
      index = word_shifted[31:0];
    end
    index_shifted = {7'h0, index} << idx_shift_i;
  end

  always_ff @(posedge clk_i) begin : proc_cur_word
    if (word_pop_o) begin
      cur_word_q <= word_head;
    end
  end

  assign u_valid_d = flush_i ? 1'b0 : (unpack_fire || (u_valid_q && !a_ready));

  always_ff @(posedge clk_i) begin : proc_unpack_data
    if (unpack_fire) begin
      u_shifted_q <= index_shifted;
      u_err_q <= word_sel.err && !queue_head.cfg_err;
      u_cfg_q <= queue_head.cfg_err;
    end
  end

  // -------------------------------------------------------------------------------------
  // Add: element address register (exact 40-bit sum; a carry above bit 31 is out of range).
  // -------------------------------------------------------------------------------------
  assign a_ready = !a_valid_q || elem_take_i;
  assign sum = {8'h0, data_base_i} + {1'b0, u_shifted_q};
  assign a_valid_d = flush_i ? 1'b0 : ((u_valid_q && a_ready) || (a_valid_q && !elem_take_i));

  always_ff @(posedge clk_i) begin : proc_add_data
    if (u_valid_q && a_ready) begin
      a_addr_q <= sum[31:0];
      a_ovf_q <= (sum[39:32] != 8'h0);
      a_err_q <= u_err_q;
      a_cfg_q <= u_cfg_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_ctrl
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
    end else begin
      u_valid_q <= u_valid_d;
      a_valid_q <= a_valid_d;
    end
  end

  assign elem_valid_o = a_valid_q;
  assign elem_addr_o = a_addr_q;
  assign elem_bad_o = a_ovf_q || a_err_q || a_cfg_q;
  assign elem_cfg_err_o = a_cfg_q;

  // -------------------------------------------------------------------------------------
  // State.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_queue_next
    queue_count_d = queue_count + QueueCntWidth'(walk_step) - QueueCntWidth'(queue_pop);
    if (flush_i) queue_count_d = '0;
  end

  assign queue_count_o = queue_count;
  assign empty_o = !queue_valid && !u_valid_q && !a_valid_q;
  assign busy_next_o = (queue_count_d != '0) || u_valid_d || a_valid_d;

endmodule
