// nj_core_lsu: data port of the integer core (TCDM, peripheral port, external path).
//
// Execute pushes a checked access (push_valid_i with push_ready_o, a registered flag).
// Requests wait in a two-entry queue (head and skid registers); the head register drives
// the port of its target, and each port's req_valid is a register, loaded with the head:
// the head is presented when (a) its CAQ-blocked flag is clear and (b) its target equals
// the target of the outstanding requests or nothing is outstanding, and at most one
// request is outstanding on the peripheral port; so responses return in request order.
// gnt (TCDM) or ready (32-bit ports) only pops the queue. A two-stage record of TCDM
// grants marks the response cycle (fixed latency 2); tcdm_rsp_i's data enter the input
// register without passing any logic of tcdm_rsp_i.valid. From that register the response
// is aligned in the next cycle and handed to the late write-back (highest priority, never
// back-pressured) with the metadata of the oldest access. Latency: push at t, request at
// t+1, TCDM response at grant + 2, write-back one cycle after the response. An err
// response is reported on memerr_o (imprecise).
module nj_core_lsu #(
    parameter int unsigned MemOutstanding = 4,  // accesses from push to response
    parameter int unsigned CaqDepth = 8
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                  [nj_pkg::HartIdxWidth-1:0] hart_idx_i,
    // push from execute
    input  logic                                             push_valid_i,
    output logic                                             push_ready_o,
    input  nj_core_pkg::nj_core_lsu_req_t                    push_req_i,
    // consistency address queue entries
    input  logic                  [CaqDepth-1:0]             caq_valid_i,
    input  nj_pkg::nj_tcdm_addr_t [CaqDepth-1:0]             caq_addr_i,
    // TCDM port
    output logic                                             tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t                             tcdm_req_o,
    input  logic                                             tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t                             tcdm_rsp_i,
    // peripheral port
    output logic                                             periph_req_valid_o,
    output nj_pkg::nj_mem32_req_t                            periph_req_o,
    input  logic                                             periph_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t                            periph_rsp_i,
    // external path
    output logic                                             ext_req_valid_o,
    output nj_pkg::nj_mem32_req_t                            ext_req_o,
    input  logic                                             ext_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t                            ext_rsp_i,
    // late write-back (never back-pressured)
    output logic                                             wb_valid_o,
    output logic                  [                     4:0] wb_rd_o,
    output logic                  [                    31:0] wb_data_o,
    // imprecise error
    output nj_core_pkg::nj_core_memerr_t                     memerr_o,
    // state
    output logic                                             queue_empty_o,  // no request waits
    output logic                                             idle_o          // nothing in flight
);

  import nj_core_pkg::*;

  localparam int unsigned OutWidth = $clog2(MemOutstanding + 1);
  localparam int unsigned MetaCountWidth = $clog2(MemOutstanding + 1);
  localparam int unsigned TcdmLatency = nj_pkg::TcdmLatency;  // grant to response

  if (MemOutstanding < 2) begin : gen_depth_check
    $error("nj_core_lsu: MemOutstanding must be at least 2");
  end
  if (TcdmLatency < 2) begin : gen_latency_check
    $error("nj_core_lsu: the grant record needs a TCDM latency of at least 2");
  end

  // Port request of one queue entry.
  typedef struct packed {
    nj_core_target_e target;
    logic [31:0] addr;
    logic we;
    logic [3:0] be;
    logic [7:0] tcdm_be;  // be placed in the 64-bit TCDM word (by addr[2]), formed at push
    logic [31:0] wdata;
    nj_pkg::nj_tcdm_amo_e amo;
  } lsu_entry_t;

  // Metadata of one access from push to response.
  typedef struct packed {
    logic [31:0] addr;
    nj_core_target_e source;
    logic store;
    nj_core_mem_size_e size;
    logic mem_unsigned;
    logic is_sc;
    logic [4:0] rd;
  } lsu_meta_t;

  // ---------------------------------------------------------------------------------------
  // Push: byte lanes and CAQ check of the new entry
  // ---------------------------------------------------------------------------------------
  lsu_entry_t                push_entry;
  lsu_meta_t                 push_meta;
  logic                      push_blocked;
  logic                      push_fire;
  logic                      meta_push_ready;
  logic       [MetaCountWidth-1:0] meta_count;

  always_comb begin : proc_push_entry
    push_entry.target = push_req_i.target;
    push_entry.addr = push_req_i.addr;
    push_entry.we = push_req_i.we;
    push_entry.amo = push_req_i.amo;
    unique case (push_req_i.size)
      MemByte: begin
        push_entry.be = 4'b0001 << push_req_i.addr[1:0];
        push_entry.wdata = {4{push_req_i.wdata[7:0]}};
      end
      MemHalf: begin
        push_entry.be = 4'b0011 << push_req_i.addr[1:0];
        push_entry.wdata = {2{push_req_i.wdata[15:0]}};
      end
      default: begin
        push_entry.be = 4'b1111;
        push_entry.wdata = push_req_i.wdata;
      end
    endcase
    // The TCDM byte enables leave the block straight from the head register.
    push_entry.tcdm_be = push_req_i.addr[2] ? {push_entry.be, 4'b0000} : {4'b0000, push_entry.be};
  end

  always_comb begin : proc_push_meta
    push_meta.addr = push_req_i.addr;
    push_meta.source = push_req_i.target;
    push_meta.store = push_req_i.we ||
        ((push_req_i.amo != nj_pkg::TcdmAmoNone) && (push_req_i.amo != nj_pkg::TcdmAmoLr));
    push_meta.size = push_req_i.size;
    push_meta.mem_unsigned = push_req_i.mem_unsigned;
    push_meta.is_sc = (push_req_i.amo == nj_pkg::TcdmAmoSc);
    push_meta.rd = push_req_i.rd;
  end

  // A TCDM access to a word an outstanding FP access uses waits (registered flag).
  function automatic logic caq_match(nj_pkg::nj_tcdm_addr_t addr, nj_core_target_e target,
                                     logic [CaqDepth-1:0] valid,
                                     nj_pkg::nj_tcdm_addr_t [CaqDepth-1:0] caq_addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < CaqDepth; i++) begin
      hit |= valid[i] && (caq_addr[i] == addr);
    end
    return hit && (target == TgtTcdm);
  endfunction

  assign push_blocked = caq_match(
      push_req_i.addr[18:3], push_req_i.target, caq_valid_i, caq_addr_i
  );

  // ---------------------------------------------------------------------------------------
  // Request queue: head register drives the port, skid register behind it
  // ---------------------------------------------------------------------------------------
  // Next state of the queue's control: presentation (one valid per target), head valid,
  // outstanding count and its target.
  typedef struct packed {
    logic                           head_valid;
    logic            [2:0]          req_valid;  // {ext, periph, tcdm}
    logic            [OutWidth-1:0] outstanding;
    nj_core_target_e                cur_target;
  } lsu_ctrl_t;

  logic                  head_valid_q;
  lsu_entry_t            head_q;
  logic                  skid_valid_q;
  lsu_entry_t            skid_q;
  logic                  head_pop;
  logic                  head_load_from_skid;
  logic                  head_load_from_push;
  logic                  skid_load;
  logic                  tcdm_req_valid_q;
  logic                  periph_req_valid_q;
  logic                  ext_req_valid_q;
  logic                  tcdm_pop;
  logic                  mem32_pop;
  logic                  head_match;
  logic                  skid_match;
  lsu_ctrl_t       [1:0] ctrl_by_gnt;  // next state for tcdm_gnt_i = 0 and 1
  lsu_ctrl_t             ctrl_d;

  nj_core_target_e                cur_target_q;
  logic            [OutWidth-1:0] outstanding_q;
  logic                           rsp_fire;

  assign push_ready_o = !skid_valid_q && meta_push_ready;
  assign push_fire = push_valid_i && push_ready_o;

  // Only the presented target's valid register is set, so each pop term is one gate from
  // its grant or ready.
  assign tcdm_pop = tcdm_req_valid_q && tcdm_gnt_i;
  assign mem32_pop = (periph_req_valid_q && periph_req_ready_i) ||
      (ext_req_valid_q && ext_req_ready_i);
  assign head_pop = tcdm_pop || mem32_pop;

  assign head_load_from_skid = skid_valid_q && (head_pop || !head_valid_q);
  assign head_load_from_push = push_fire && !skid_valid_q && (head_pop || !head_valid_q);
  assign skid_load = push_fire && !head_load_from_push;

  // The head is checked against the CAQ every cycle (a CAQ retirement releases it one cycle
  // late, through the presentation registers); an entry moving up from the skid register
  // is checked as it moves.
  assign head_match = caq_match(head_q.addr[18:3], head_q.target, caq_valid_i, caq_addr_i);
  assign skid_match = caq_match(skid_q.addr[18:3], skid_q.target, caq_valid_i, caq_addr_i);

  // The TCDM grant arrives late (through the data-port mux); everything else here starts
  // from registers, the CAQ, execute's push and the 32-bit ports' ready. So the next state
  // is built for both grant values and the grant only selects one. The head is presented
  // when it is valid, not blocked, and nothing is outstanding or only requests to its own
  // target (never two on the peripheral port).
  for (genvar g = 0; g < 2; g++) begin : gen_ctrl_next
    logic            pop;
    logic            load_skid;
    logic            load_push;
    logic            blocked;
    logic            present;
    nj_core_target_e target;

    always_comb begin : proc_ctrl_next
      pop = ((g == 1) && tcdm_req_valid_q) || mem32_pop;
      load_skid = skid_valid_q && (pop || !head_valid_q);
      load_push = push_fire && !skid_valid_q && (pop || !head_valid_q);
      ctrl_by_gnt[g].head_valid = load_skid || load_push || (head_valid_q && !pop);
      if (load_skid) begin
        target  = skid_q.target;
        blocked = skid_match;
      end else if (load_push) begin
        target  = push_req_i.target;
        blocked = push_blocked;
      end else begin
        target  = head_q.target;
        blocked = head_match;
      end
      ctrl_by_gnt[g].cur_target = pop ? head_q.target : cur_target_q;
      if (pop && !rsp_fire) begin
        ctrl_by_gnt[g].outstanding = outstanding_q + 1'b1;
      end else if (!pop && rsp_fire) begin
        ctrl_by_gnt[g].outstanding = outstanding_q - 1'b1;
      end else begin
        ctrl_by_gnt[g].outstanding = outstanding_q;
      end
      present = ctrl_by_gnt[g].head_valid && !blocked;
      if (ctrl_by_gnt[g].outstanding != '0) begin
        if ((target != ctrl_by_gnt[g].cur_target) || (target == TgtPeriph)) begin
          present = 1'b0;
        end
      end
      ctrl_by_gnt[g].req_valid = {
        present && (target == TgtExt),
        present && (target == TgtPeriph),
        present && (target == TgtTcdm)
      };
    end
  end

  assign ctrl_d = tcdm_gnt_i ? ctrl_by_gnt[1] : ctrl_by_gnt[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_queue_ctrl
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      head_valid_q <= ctrl_d.head_valid;
      if (skid_load) begin
        skid_valid_q <= 1'b1;
      end else if (head_load_from_skid) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_queue_data
    if (head_load_from_skid) begin
      head_q <= skid_q;
    end else if (head_load_from_push) begin
      head_q <= push_entry;
    end
    if (skid_load) begin
      skid_q <= push_entry;
    end
  end

  // Outstanding requests of the current target, and the port valids (registers loaded with
  // the head's next state).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      cur_target_q       <= TgtTcdm;
      outstanding_q      <= '0;
      tcdm_req_valid_q   <= 1'b0;
      periph_req_valid_q <= 1'b0;
      ext_req_valid_q    <= 1'b0;
    end else begin
      cur_target_q       <= ctrl_d.cur_target;
      outstanding_q      <= ctrl_d.outstanding;
      tcdm_req_valid_q   <= ctrl_d.req_valid[0];
      periph_req_valid_q <= ctrl_d.req_valid[1];
      ext_req_valid_q    <= ctrl_d.req_valid[2];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Port outputs (all from the head register)
  // ---------------------------------------------------------------------------------------
  assign tcdm_req_valid_o = tcdm_req_valid_q;
  assign periph_req_valid_o = periph_req_valid_q;
  assign ext_req_valid_o = ext_req_valid_q;

  always_comb begin : proc_tcdm_req
    tcdm_req_o.addr = head_q.addr[18:3];
    tcdm_req_o.we = head_q.we;
    tcdm_req_o.be = head_q.tcdm_be;
    tcdm_req_o.wdata = {head_q.wdata, head_q.wdata};
    tcdm_req_o.amo = head_q.amo;
    tcdm_req_o.hart = hart_idx_i;
  end

  always_comb begin : proc_mem32_req
    periph_req_o.addr = head_q.addr;
    periph_req_o.we = head_q.we;
    periph_req_o.be = head_q.be;
    periph_req_o.wdata = head_q.wdata;
    ext_req_o = periph_req_o;
  end

  // ---------------------------------------------------------------------------------------
  // Metadata queue (push to response)
  // ---------------------------------------------------------------------------------------
  lsu_meta_t meta_head;
  logic      meta_valid;
  logic      meta_pop;

  nj_fifo #(
      .data_t     (lsu_meta_t),
      .Depth      (MemOutstanding),
      .FallThrough(1'b0)
  ) u_meta_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push_fire),
      .push_ready_o(meta_push_ready),
      .push_data_i (push_meta),
      .pop_valid_o (meta_valid),
      .pop_ready_i (meta_pop),
      .pop_data_o  (meta_head),
      .count_o     (meta_count)
  );

  // ---------------------------------------------------------------------------------------
  // Response input register and alignment
  // ---------------------------------------------------------------------------------------
  logic        rsp_valid_q;
  logic [63:0] rsp_data_q;
  logic        rsp_err_q;
  logic        rsp_sc_fail_q;
  logic [31:0] rsp_word;
  logic [15:0] rsp_low;
  logic [31:0] load_data;

  logic [TcdmLatency-1:0] tcdm_rec_q;
  logic                   tcdm_rsp_due;

  // Grant record: a TCDM response arrives exactly TcdmLatency cycles after its grant, so
  // the record, not the late tcdm_rsp_i.valid, marks it (the checker compares the two).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_tcdm_rec
    if (!rst_ni) begin
      tcdm_rec_q <= '0;
    end else begin
      tcdm_rec_q <= {tcdm_rec_q[TcdmLatency-2:0], tcdm_pop};
    end
  end

  assign tcdm_rsp_due = tcdm_rec_q[TcdmLatency-1];

  // Only the current target has requests outstanding, so at most one response is valid.
  assign rsp_fire = tcdm_rsp_due || periph_rsp_i.valid || ext_rsp_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_valid
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_fire;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (rsp_fire) begin
      if (tcdm_rsp_due) begin
        rsp_data_q    <= tcdm_rsp_i.rdata;
        rsp_err_q     <= tcdm_rsp_i.err;
        rsp_sc_fail_q <= tcdm_rsp_i.sc_fail;
      end else if (periph_rsp_i.valid) begin
        rsp_data_q    <= {periph_rsp_i.rdata, periph_rsp_i.rdata};
        rsp_err_q     <= periph_rsp_i.err;
        rsp_sc_fail_q <= 1'b0;
      end else begin
        rsp_data_q    <= {ext_rsp_i.rdata, ext_rsp_i.rdata};
        rsp_err_q     <= ext_rsp_i.err;
        rsp_sc_fail_q <= 1'b0;
      end
    end
  end

  assign meta_pop = rsp_valid_q;
  assign rsp_word = meta_head.addr[2] ? rsp_data_q[63:32] : rsp_data_q[31:0];
  assign rsp_low = 16'(rsp_word >> {meta_head.addr[1:0], 3'b000});

  always_comb begin : proc_align
    unique case (meta_head.size)
      MemByte: begin
        load_data = {{24{!meta_head.mem_unsigned && rsp_low[7]}}, rsp_low[7:0]};
      end
      MemHalf: begin
        load_data = {{16{!meta_head.mem_unsigned && rsp_low[15]}}, rsp_low};
      end
      default: begin
        load_data = rsp_word;
      end
    endcase
    if (meta_head.is_sc) begin
      load_data = {31'd0, rsp_sc_fail_q};
    end
  end

  assign wb_valid_o = rsp_valid_q && (meta_head.rd != 5'd0);
  assign wb_rd_o = meta_head.rd;
  assign wb_data_o = load_data;

  always_comb begin : proc_memerr
    memerr_o.valid = rsp_valid_q && rsp_err_q;
    memerr_o.addr = meta_head.addr;
    memerr_o.source = meta_head.source;
    memerr_o.store = meta_head.store;
  end

  assign queue_empty_o = !head_valid_q && !skid_valid_q;
  assign idle_o = !head_valid_q && !skid_valid_q && (meta_count == '0);

  // meta_valid is implied by rsp_valid_q; tcdm_rsp_i.valid equals the grant record.
  logic unused_meta_valid;
  logic unused_tcdm_rsp_valid;
  assign unused_meta_valid = meta_valid;
  assign unused_tcdm_rsp_valid = tcdm_rsp_i.valid;

endmodule
