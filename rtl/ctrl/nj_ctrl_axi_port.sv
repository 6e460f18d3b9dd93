// nj_ctrl_axi_port: the host's AXI4 subordinate port into the control block.
//
// AW, W and AR each go into a one-entry holding register (ready is a register, high while it
// is empty). One burst is served at a time, reads and writes alternating when both wait; each
// beat becomes one or two 32-bit register accesses through the arbiter, one at a time: a
// write beat writes the lower register when any of wstrb[3:0] is set, then the upper one
// when any of wstrb[7:4] is set; a read beat of size 3 reads both (lower first), a narrower
// one the register selected by addr[2]. Beat addresses follow INCR, FIXED and WRAP. A beat
// with size > 3 accesses nothing and answers SLVERR. B carries SLVERR when any beat failed;
// each R beat carries its own. B and R come from registers.
module nj_ctrl_axi_port (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 subordinate port from the interconnect
    input  nj_pkg::nj_axi_req_t axi_req_i,
    output nj_pkg::nj_axi_rsp_t axi_rsp_o,

    // Register access towards the arbiter
    output logic                          reg_req_valid_o,
    output nj_ctrl_pkg::nj_ctrl_reg_req_t reg_req_o,
    input  logic                          reg_gnt_i,
    input  logic                          reg_rsp_valid_i,
    input  nj_ctrl_pkg::nj_ctrl_reg_rsp_t reg_rsp_i
);

  localparam int unsigned AddrWidth = nj_ctrl_pkg::RegAddrWidth;
  localparam logic [2:0] MaxSize = 3'd3;  // 8 bytes, the data bus width

  typedef logic [AddrWidth-1:0] offset_t;

  typedef enum logic [2:0] {
    EngIdle,
    EngWrBeat,  // a write beat: wait for its data, choose its accesses
    EngWrSub,   // register accesses of a write beat
    EngWrResp,  // B valid
    EngRdBeat,  // a read beat: choose its accesses
    EngRdSub,   // register accesses of a read beat
    EngRdData   // R valid
  } eng_state_e;

  // Holding registers. *_free_q (reset high) is the channel's ready output and drives
  // nothing else but its own next state; *_held_q is its complement for the port's logic, so
  // the output flop has no internal fanout (the ready leaves the block straight from it).
  logic aw_free_q;
  logic ar_free_q;
  logic w_free_q;
  logic aw_held_q;
  logic ar_held_q;
  logic w_held_q;
  nj_pkg::nj_axi_ax_t aw_q;
  nj_pkg::nj_axi_ax_t ar_q;
  nj_pkg::nj_axi_w_t w_q;
  logic aw_fire;
  logic ar_fire;
  logic w_fire;

  // Engine
  eng_state_e state_q;
  eng_state_e state_d;
  logic last_read_q;  // the last burst served was a read
  logic start_write;
  logic start_read;
  logic [nj_pkg::AxiIdWidth-1:0] cur_id_q;
  offset_t cur_addr_q;
  logic [7:0] cur_len_q;
  logic [7:0] beats_left_q;
  logic [2:0] cur_size_q;
  nj_pkg::nj_axi_burst_e cur_burst_q;
  logic beat_done;
  logic beat_last;
  offset_t next_addr;

  // Register accesses of the current beat: todo bit 0 lower word, bit 1 upper word.
  logic [1:0] todo_q;
  logic [1:0] todo_d;
  logic sub_hi;
  logic pending_q;
  logic pending_d;
  logic wr_err_q;
  logic wr_err_d;
  logic [63:0] rdata_q;
  logic rd_err_q;

  // Responses
  logic b_valid_q;
  nj_pkg::nj_axi_b_t b_q;
  logic r_valid_q;
  nj_pkg::nj_axi_r_t r_q;
  logic b_load;
  logic r_load;
  logic r_size_err;

  // Next beat address of the current burst.
  function automatic offset_t beat_next_addr(offset_t addr, logic [2:0] size,
                                             nj_pkg::nj_axi_burst_e burst, logic [7:0] len);
    offset_t step;
    offset_t incr;
    offset_t wrap_mask;
    step = offset_t'(1) << size;
    incr = (addr & ~(step - offset_t'(1))) + step;
    wrap_mask = ((offset_t'(len) + offset_t'(1)) << size) - offset_t'(1);
    unique case (burst)
      nj_pkg::AxiBurstFixed: return addr;
      nj_pkg::AxiBurstWrap: return (addr & ~wrap_mask) | (incr & wrap_mask);
      default: return incr;
    endcase
  endfunction

  always_comb begin
    aw_fire = axi_req_i.aw_valid && !aw_held_q;
    ar_fire = axi_req_i.ar_valid && !ar_held_q;
    w_fire = axi_req_i.w_valid && !w_held_q;
  end

  always_comb begin
    start_write = (state_q == EngIdle) && aw_held_q && (!ar_held_q || last_read_q);
    start_read = (state_q == EngIdle) && ar_held_q && !start_write;
    beat_last = (beats_left_q == 8'd0);
    next_addr = beat_next_addr(cur_addr_q, cur_size_q, cur_burst_q, cur_len_q);
    sub_hi = !todo_q[0];
    r_size_err = (cur_size_q > MaxSize);
  end

  // Engine sequencing. beat_done marks the end of a write beat (its data is consumed) or
  // the loading of an R beat.
  always_comb begin
    state_d = state_q;
    todo_d = todo_q;
    pending_d = pending_q && !reg_gnt_i;
    wr_err_d = wr_err_q;
    beat_done = 1'b0;
    b_load = 1'b0;
    r_load = 1'b0;
    unique case (state_q)
      EngIdle: begin
        if (start_write) begin
          wr_err_d = 1'b0;
          state_d = EngWrBeat;
        end else if (start_read) begin
          state_d = EngRdBeat;
        end
      end
      EngWrBeat: begin
        if (w_held_q) begin
          todo_d = {|w_q.strb[7:4], |w_q.strb[3:0]};
          if (cur_size_q > MaxSize) begin
            wr_err_d = 1'b1;
            beat_done = 1'b1;
          end else if (todo_d == 2'b00) begin
            beat_done = 1'b1;
          end else begin
            pending_d = 1'b1;
            state_d = EngWrSub;
          end
        end
      end
      EngWrSub: begin
        if (reg_rsp_valid_i) begin
          wr_err_d = wr_err_q || reg_rsp_i.err;
          todo_d[sub_hi] = 1'b0;
          if (todo_d == 2'b00) begin
            beat_done = 1'b1;
          end else begin
            pending_d = 1'b1;
          end
        end
      end
      EngWrResp: begin
        if (axi_req_i.b_ready) begin
          state_d = EngIdle;
        end
      end
      EngRdBeat: begin
        if (r_size_err) begin
          r_load = 1'b1;
          state_d = EngRdData;
        end else begin
          todo_d = (cur_size_q == MaxSize) ? 2'b11 : (cur_addr_q[2] ? 2'b10 : 2'b01);
          pending_d = 1'b1;
          state_d = EngRdSub;
        end
      end
      EngRdSub: begin
        if (reg_rsp_valid_i) begin
          todo_d[sub_hi] = 1'b0;
          if (todo_d == 2'b00) begin
            r_load = 1'b1;
            state_d = EngRdData;
          end else begin
            pending_d = 1'b1;
          end
        end
      end
      EngRdData: begin
        if (axi_req_i.r_ready) begin
          state_d = r_q.last ? EngIdle : EngRdBeat;
        end
      end
      default: begin
        state_d = EngIdle;
      end
    endcase
    // The end of a write beat: the burst's response or the next beat.
    if ((state_q == EngWrBeat || state_q == EngWrSub) && beat_done) begin
      if (beat_last) begin
        b_load = 1'b1;
        state_d = EngWrResp;
      end else begin
        state_d = EngWrBeat;
      end
    end
  end

  // Holding registers and engine control state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_free_q <= 1'b1;
      ar_free_q <= 1'b1;
      w_free_q <= 1'b1;
      aw_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      w_held_q <= 1'b0;
      state_q <= EngIdle;
      last_read_q <= 1'b0;
      pending_q <= 1'b0;
      todo_q <= '0;
      wr_err_q <= 1'b0;
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_free_q <= 1'b0;
        aw_held_q <= 1'b1;
      end else if (state_q == EngWrResp && axi_req_i.b_ready) begin
        aw_free_q <= 1'b1;
        aw_held_q <= 1'b0;
      end
      if (ar_fire) begin
        ar_free_q <= 1'b0;
        ar_held_q <= 1'b1;
      end else if (state_q == EngRdData && axi_req_i.r_ready && r_q.last) begin
        ar_free_q <= 1'b1;
        ar_held_q <= 1'b0;
      end
      if (w_fire) begin
        w_free_q <= 1'b0;
        w_held_q <= 1'b1;
      end else if ((state_q == EngWrBeat || state_q == EngWrSub) && beat_done) begin
        w_free_q <= 1'b1;
        w_held_q <= 1'b0;
      end
      if (start_write) begin
        last_read_q <= 1'b0;
      end else if (start_read) begin
        last_read_q <= 1'b1;
      end
      state_q <= state_d;
      pending_q <= pending_d;
      todo_q <= todo_d;
      wr_err_q <= wr_err_d;
      if (b_load) begin
        b_valid_q <= 1'b1;
      end else if (axi_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
      if (r_load) begin
        r_valid_q <= 1'b1;
      end else if (axi_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      aw_q <= axi_req_i.aw;
    end
    if (ar_fire) begin
      ar_q <= axi_req_i.ar;
    end
    if (w_fire) begin
      w_q <= axi_req_i.w;
    end
  end

  // Burst state: loaded at the start of a burst, advanced after each beat.
  always_ff @(posedge clk_i) begin
    if (start_write || start_read) begin
      cur_id_q <= start_write ? aw_q.id : ar_q.id;
      cur_addr_q <= start_write ? aw_q.addr[AddrWidth-1:0] : ar_q.addr[AddrWidth-1:0];
      cur_len_q <= start_write ? aw_q.len : ar_q.len;
      beats_left_q <= start_write ? aw_q.len : ar_q.len;
      cur_size_q <= start_write ? aw_q.size : ar_q.size;
      cur_burst_q <= start_write ? aw_q.burst : ar_q.burst;
    end else if (((state_q == EngWrBeat || state_q == EngWrSub) && beat_done && !beat_last) ||
                 (state_q == EngRdData && axi_req_i.r_ready && !r_q.last)) begin
      cur_addr_q <= next_addr;
      beats_left_q <= beats_left_q - 8'd1;
    end
  end

  // Read data of the current beat, assembled lane by lane.
  always_ff @(posedge clk_i) begin
    if (state_q == EngRdBeat) begin
      rdata_q <= '0;
      rd_err_q <= r_size_err;
    end else if (state_q == EngRdSub && reg_rsp_valid_i) begin
      if (sub_hi) begin
        rdata_q[63:32] <= reg_rsp_i.rdata;
      end else begin
        rdata_q[31:0] <= reg_rsp_i.rdata;
      end
      rd_err_q <= rd_err_q || reg_rsp_i.err;
    end
  end

  // Response registers. The R payload is loaded when the beat's last access answers.
  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_q.id <= cur_id_q;
      b_q.resp <= wr_err_d ? nj_pkg::AxiRespSlverr : nj_pkg::AxiRespOkay;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) begin
      r_q.id <= cur_id_q;
      r_q.last <= beat_last;
      if (r_size_err) begin
        r_q.data <= '0;
        r_q.resp <= nj_pkg::AxiRespSlverr;
      end else begin
        r_q.data <= sub_hi ? {reg_rsp_i.rdata, rdata_q[31:0]} : {rdata_q[63:32], reg_rsp_i.rdata};
        r_q.resp <= (rd_err_q || reg_rsp_i.err) ? nj_pkg::AxiRespSlverr : nj_pkg::AxiRespOkay;
      end
    end
  end

  // Register access of the current beat.
  always_comb begin
    reg_req_valid_o = pending_q;
    reg_req_o.addr = {cur_addr_q[AddrWidth-1:3], sub_hi, 2'b00};
    reg_req_o.we = (state_q == EngWrSub);
    reg_req_o.wdata = sub_hi ? w_q.data[63:32] : w_q.data[31:0];
    reg_req_o.be = sub_hi ? w_q.strb[7:4] : w_q.strb[3:0];
  end

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.aw_ready = aw_free_q;
    axi_rsp_o.w_ready = w_free_q;
    axi_rsp_o.ar_ready = ar_free_q;
    axi_rsp_o.b_valid = b_valid_q;
    axi_rsp_o.b = b_q;
    axi_rsp_o.r_valid = r_valid_q;
    axi_rsp_o.r = r_q;
  end

  // Carried, not interpreted: lock, cache, prot, qos, the address above the window and wlast
  // (the burst length counts the beats).
  logic unused_axi;
  assign unused_axi = ^{aw_q.lock, aw_q.cache, aw_q.prot, aw_q.qos, aw_q.addr[31:AddrWidth],
                        ar_q.lock, ar_q.cache, ar_q.prot, ar_q.qos, ar_q.addr[31:AddrWidth],
                        w_q.last};

endmodule
