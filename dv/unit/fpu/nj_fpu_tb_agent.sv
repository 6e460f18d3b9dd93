// nj_fpu_tb_agent: drives requests into nj_fpu and takes its results, one cycle at a time.
//
// At every falling clock edge the agent drives in_valid/in_req and out_ready, waits one
// time step and reads the outputs: in_valid && in_ready is an accept at the next rising
// edge, out_valid && out_ready a result. Checked every cycle, from the interface chapter:
// a request once valid stays valid and unchanged until accepted (the agent's own side);
// in_ready, out_valid, out_rsp and busy do not change when only the inputs change (they
// leave registers); a result held by back-pressure stays valid and unchanged; busy equals
// "an accepted operation has not left the FPU"; no operation waits longer than MaxWait
// cycles; no more operations in flight than the output queue and the divider hold; during
// reset out_valid and busy are low.
//
// Knobs: gap_pct (chance of an idle input cycle), gap_burst_pct (chance of a gap of 8 to 40
// cycles), bp_pct (chance of out_ready low), stall_pct (chance of out_ready low for 5 to 40
// cycles), fill (random data in operand bits the operation does not read), reset_at (assert
// reset once, after this many accepts; 0: never).
class nj_fpu_tb_agent;
  localparam int unsigned MaxWait = 5000;
  // Output queue entries (FmaLatency + 2), plus the divider's input register and engine:
  // the most operations the FPU can hold, by the FPU chapter's credit rule.
  localparam int unsigned MaxInFlight = nj_fp_pkg::FmaLatency + 2 + 2;

  virtual nj_fpu_tb_if vif;
  nj_fpu_tb_scoreboard sb;

  int unsigned gap_pct;
  int unsigned gap_burst_pct;
  int unsigned bp_pct;
  int unsigned stall_pct;
  bit fill;
  int unsigned reset_at;
  bit reset_done;

  int unsigned cycle;  // falling edges since the start
  logic [7:0] next_tag;
  int unsigned stall_left;
  int unsigned gap_left;
  // the result held by back-pressure in the previous cycle
  bit held_valid;
  nj_fp_pkg::nj_fpu_rsp_t held_rsp;
  // input-side statistics of the last stream
  int unsigned stream_first_accept;
  int unsigned stream_last_accept;
  int unsigned stream_accepts;
  int unsigned stream_refused;  // cycles with in_valid high and in_ready low

  function new(virtual nj_fpu_tb_if vif, nj_fpu_tb_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    fill = 1'b1;
    next_tag = 8'($urandom());
  endfunction

  function automatic logic [7:0] alloc_tag();
    // a rolling tag skipping tags in flight: a stale result after a reset shows a tag
    // that is not reused for the next 200 or so operations
    while (sb.tag_busy(next_tag)) next_tag++;
    return next_tag++;
  endfunction

  function automatic bit pick_out_ready();
    if (stall_left != 0) begin
      stall_left--;
      return 1'b0;
    end
    if (stall_pct != 0 && $urandom_range(0, 999) < stall_pct * 10) begin
      stall_left = $urandom_range(4, 39);
      return 1'b0;
    end
    return $urandom_range(0, 99) >= bp_pct;
  endfunction

  function automatic bit pick_gap();
    if (gap_left != 0) begin
      gap_left--;
      return 1'b1;
    end
    if (gap_burst_pct != 0 && $urandom_range(0, 999) < gap_burst_pct * 10) begin
      gap_left = $urandom_range(7, 39);
      return 1'b1;
    end
    return $urandom_range(0, 99) < gap_pct;
  endfunction

  // Random data on the request port while in_valid is low.
  function automatic nj_fp_pkg::nj_fpu_req_t rand_req();
    logic [7*32-1:0] junk;
    junk = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    return junk[$bits(nj_fp_pkg::nj_fpu_req_t)-1:0];
  endfunction

  task automatic reset_cycles(int unsigned n);
    vif.rst_n = 1'b0;
    vif.in_valid = 1'b0;
    vif.out_ready = 1'b0;
    held_valid = 1'b0;
    for (int unsigned i = 0; i < n; i++) begin
      @(negedge vif.clk_i);
      cycle++;
      #1;
      if (vif.out_valid !== 1'b0) sb.protocol_error("out_valid_o not low during reset");
      if (vif.busy !== 1'b0) sb.protocol_error("busy_o not low during reset");
    end
    vif.rst_n = 1'b1;
  endtask

  // Issues every vector of vecs (in order) under the current knobs and returns when all
  // results are back (or discarded by a reset).
  task automatic run(ref nj_fpu_tb_vec vecs[$]);
    int unsigned next;
    bit pending;
    nj_fpu_tb_vec cur;
    logic [7:0] cur_tag;
    nj_fp_pkg::nj_fpu_req_t cur_req;
    next = 0;
    pending = 1'b0;
    stream_accepts = 0;
    stream_refused = 0;
    while (next < vecs.size() || pending || sb.in_flight() != 0) begin
      bit in_ready_before;
      bit out_valid_before;
      bit busy_before;
      nj_fp_pkg::nj_fpu_rsp_t rsp_before;
      int unsigned flight_before;
      @(negedge vif.clk_i);
      cycle++;
      in_ready_before = vif.in_ready;
      out_valid_before = vif.out_valid;
      busy_before = vif.busy;
      rsp_before = vif.out_rsp;
      flight_before = sb.in_flight();
      // reset under traffic, once, preferably while a division or square root is in flight
      // (so that the divider's state is reset too)
      if (reset_at != 0 && !reset_done && sb.issued >= reset_at &&
          (sb.divsqrt_in_flight() || sb.issued >= reset_at + 200)) begin
        reset_done = 1'b1;
        $display("reset under traffic at cycle %0d: %0d in flight, divider busy %0d", cycle,
                 sb.in_flight(), sb.divsqrt_in_flight());
        sb.drop_all();
        pending = 1'b0;
        reset_cycles($urandom_range(1, 4));
        continue;
      end
      // drive
      if (!pending && next < vecs.size() && !pick_gap()) begin
        cur = vecs[next++];
        cur_tag = alloc_tag();
        cur_req = cur.make_req(cur_tag, fill);
        pending = 1'b1;
      end
      vif.in_valid = pending;
      if (pending) vif.in_req = cur_req;
      else if (fill) vif.in_req = rand_req();
      vif.out_ready = pick_out_ready();
      #1;
      // outputs leave registers: unchanged by the inputs just driven
      if (vif.in_ready !== in_ready_before || vif.out_valid !== out_valid_before ||
          vif.busy !== busy_before || vif.out_rsp !== rsp_before) begin
        sb.protocol_error($sformatf("cycle %0d: an output changed with the inputs", cycle));
      end
      if (vif.in_ready === 1'bx || vif.out_valid === 1'bx || vif.busy === 1'bx) begin
        sb.protocol_error($sformatf("cycle %0d: X on in_ready, out_valid or busy", cycle));
      end
      if (vif.busy !== (flight_before != 0)) begin
        sb.protocol_error(
            $sformatf(
            "cycle %0d: busy_o %b with %0d operations in flight", cycle, vif.busy, flight_before));
      end
      if (held_valid && (vif.out_valid !== 1'b1 || vif.out_rsp !== held_rsp)) begin
        sb.protocol_error($sformatf(
                          "cycle %0d: result withdrawn or changed under back-pressure", cycle));
      end
      held_valid = vif.out_valid && !vif.out_ready;
      held_rsp = vif.out_rsp;
      if (vif.out_valid && vif.out_ready) sb.result(vif.out_rsp, cycle);
      if (pending) begin
        if (vif.in_ready) begin
          sb.accept(cur_tag, cur, cycle);
          if (sb.in_flight() > MaxInFlight) begin
            sb.protocol_error(
                $sformatf(
                "cycle %0d: %0d operations accepted and not returned", cycle, sb.in_flight()));
          end
          if (stream_accepts == 0) stream_first_accept = cycle;
          stream_last_accept = cycle;
          stream_accepts++;
          pending = 1'b0;
        end else begin
          stream_refused++;
        end
      end
      if ((cycle & 255) == 0 && cycle - sb.oldest(cycle) > MaxWait) begin
        sb.protocol_error(
            $sformatf(
            "cycle %0d: an operation waits for its result since cycle %0d", cycle, sb.oldest(cycle)
            ));
        return;
      end
      if (sb.protocol_errors > 50) return;
    end
    vif.in_valid = 1'b0;
  endtask

  // Waits until nothing is in flight and busy_o is low, then n more cycles.
  task automatic idle(int unsigned n);
    vif.in_valid = 1'b0;
    vif.out_ready = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      @(negedge vif.clk_i);
      cycle++;
      #1;
      if (vif.out_valid) sb.protocol_error("result while nothing is in flight");
      if (vif.busy) sb.protocol_error("busy_o high while nothing is in flight");
    end
  endtask
endclass
