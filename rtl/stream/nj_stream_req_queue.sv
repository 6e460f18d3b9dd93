// nj_stream_req_queue: two-entry TCDM request queue of a stream unit (own port, lend port).
//
// A head register (presented on the port: head_o is a flop output, no select after it) and
// a tail register behind it, each with a valid bit. push_i is allowed only while full_o = 0,
// and full_o is a function of the registers only (both valid), so the producers (address
// generator, element pipeline, credits) never see the grant. A push goes into the head when
// the head is empty or popped with the tail empty, else into the tail. pop_i (the grant, or
// a checked entry that is not presented) clears the head or moves the tail into it: the
// grant drives the head's valid bit and the load enable of its data (select from registers).
// flush_i discards the tail (not presented: discard_o with its data, so the unit returns its
// credits) and marks the head dropped (a presented request stays until granted, TCDM rule;
// head_drop_o). push_i must be 0 while flush_i is 1. Latency: a push is at the head in the
// next cycle when the queue is empty or its head is popped with the tail empty.
// slot_*_o: both entries, head first (status of the unit). head_show_o: a register of its
// own, the head holds an entry pushed with push_show_i (one to present on the port).
module nj_stream_req_queue #(
    parameter type data_t = logic
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    // push side (registered room)
    input  logic            push_i,
    input  data_t           push_data_i,
    input  logic            push_show_i,
    output logic            full_o,
    // head (presented)
    output logic            head_valid_o,
    output logic            head_show_o,
    output data_t           head_o,
    output logic            head_drop_o,
    input  logic            pop_i,
    // flush discard
    output logic            discard_o,
    output data_t           discard_data_o,
    // slots: [0] head, [1] tail
    output logic  [1:0]     slot_valid_o,
    output data_t [1:0]     slot_data_o
);

  logic  head_valid_q;
  logic  head_valid_d;
  logic  head_drop_q;
  logic  head_drop_d;
  logic  head_show_q;
  logic  head_show_d;
  data_t head_q;
  data_t head_next;
  logic  head_load;
  logic  head_keep;
  logic  tail_valid_q;
  logic  tail_valid_d;
  data_t tail_q;
  logic  tail_show_q;
  logic  tail_load;
  logic  pop;

  assign full_o = head_valid_q && tail_valid_q;
  assign pop = pop_i && head_valid_q;
  assign head_keep = head_valid_q && !pop;
  assign discard_o = flush_i && tail_valid_q;
  assign discard_data_o = tail_q;

  // The tail is valid only behind a valid head. The head's data come from the tail when it
  // holds an entry, else from the push (a register select; the grant only enables the load,
  // which is open whenever the head is free after this cycle, valid entry or not).
  always_comb begin : proc_head_next
    head_next = tail_valid_q ? tail_q : push_data_i;
    head_load = !head_valid_q || pop;
    head_valid_d = head_keep || (!flush_i && (push_i || tail_valid_q));
    // An entry that moves into the head is fresh (a flush discards the tail instead).
    head_drop_d = head_keep && (head_drop_q || flush_i);
    // The presented flag follows the entry into the head, so the port's valid leaves a flop
    // with no gate after it.
    head_show_d = head_keep ? head_show_q :
                  (!flush_i && (tail_valid_q ? tail_show_q : (push_i && push_show_i)));
  end

  // The tail's data load needs no grant: when the head is popped with the tail empty the push
  // goes into the head and the tail's copy stays invalid.
  always_comb begin : proc_tail_next
    tail_load = push_i && head_valid_q;
    tail_valid_d = !flush_i && (tail_valid_q ? (!pop || push_i) : (push_i && head_keep));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_drop_q <= 1'b0;
      head_show_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
      head_drop_q <= head_drop_d;
      head_show_q <= head_show_d;
      tail_valid_q <= tail_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (head_load) begin
      head_q <= head_next;
    end
    if (tail_load) begin
      tail_q <= push_data_i;
      tail_show_q <= push_show_i;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_show_o = head_show_q;
  assign head_o = head_q;
  assign head_drop_o = head_drop_q;
  assign slot_valid_o = {tail_valid_q, head_valid_q};
  assign slot_data_o = {tail_q, head_q};

endmodule
