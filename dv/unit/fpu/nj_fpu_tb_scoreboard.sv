// nj_fpu_tb_scoreboard: operations in flight by tag, and the check of every result against
// its vector: all 64 result bits and all five flags (2xFP32: each lane reported on its
// own). A result must carry the tag of an operation in flight and retires it, so a lost,
// duplicated or invented result is an error; results may return in any order. Keeps the
// count of checked vectors per operation, format and rounding mode, the mismatches per
// operation, the latency range per latency class and the out-of-order completions.
class nj_fpu_tb_scoreboard;
  localparam int unsigned MaxPrint = 30;

  nj_fpu_tb_vec inflight[int unsigned];
  int unsigned accept_cycle[int unsigned];
  int unsigned accept_seq[int unsigned];

  int unsigned issued;
  int unsigned checked;
  int unsigned discarded;  // in flight when a reset came
  int unsigned errors;  // result mismatches
  int unsigned protocol_errors;
  int unsigned out_of_order;
  int unsigned next_seq;
  int unsigned max_seq_done;
  bit any_done;

  int unsigned count_kind[string];  // "fmadd.d"
  int unsigned count_kind_rm[string];  // "fmadd.d rne"
  int unsigned fail_kind_rm[string];
  int unsigned lat_min[string];
  int unsigned lat_max[string];
  int unsigned lat_sum[string];
  int unsigned lat_n[string];
  int unsigned last_latency;
  logic [7:0] last_tag;
  string first_error;
  string first_protocol_error;

  function automatic void protocol_error(string msg);
    protocol_errors++;
    if (protocol_errors == 1) first_protocol_error = msg;
    if (protocol_errors <= MaxPrint) $display("PROTOCOL ERROR: %s", msg);
  endfunction

  function automatic bit tag_busy(logic [7:0] tag);
    return inflight.exists(int'(tag));
  endfunction

  function automatic bit divsqrt_in_flight();
    foreach (inflight[t]) if (inflight[t].is_divsqrt()) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned in_flight();
    return inflight.num();
  endfunction

  function automatic void accept(logic [7:0] tag, nj_fpu_tb_vec v, int unsigned cycle);
    if (inflight.exists(int'(tag))) begin
      protocol_error($sformatf("bench issued tag %0d twice", tag));
    end
    inflight[int'(tag)] = v;
    accept_cycle[int'(tag)] = cycle;
    accept_seq[int'(tag)] = next_seq++;
    issued++;
  endfunction

  // Accept cycle of the oldest operation in flight (the current cycle when none is).
  function automatic int unsigned oldest(int unsigned now);
    int unsigned o;
    o = now;
    foreach (accept_cycle[t]) if (accept_cycle[t] < o) o = accept_cycle[t];
    return o;
  endfunction

  function automatic void result(nj_fp_pkg::nj_fpu_rsp_t rsp, int unsigned cycle);
    nj_fpu_tb_vec v;
    int unsigned t;
    string key;
    string lat_key;
    int unsigned lat;
    t = int'(rsp.tag);
    if (!inflight.exists(t)) begin
      protocol_error(
          $sformatf(
          "result with tag %0d, which is not in flight (result %016h)", rsp.tag, rsp.result));
      return;
    end
    v = inflight[t];
    lat = cycle - accept_cycle[t];
    v.latency = lat;
    last_latency = lat;
    last_tag = rsp.tag;
    if (any_done && accept_seq[t] < max_seq_done) out_of_order++;
    if (!any_done || accept_seq[t] > max_seq_done) max_seq_done = accept_seq[t];
    any_done = 1'b1;
    inflight.delete(t);
    accept_cycle.delete(t);
    accept_seq.delete(t);
    checked++;
    key = v.rounds() ? {v.kind_name(), " ", v.rm_name()} : v.kind_name();
    if (!count_kind.exists(v.kind_name())) count_kind[v.kind_name()] = 0;
    count_kind[v.kind_name()]++;
    if (!count_kind_rm.exists(key)) count_kind_rm[key] = 0;
    count_kind_rm[key]++;
    lat_key = v.lat_class();
    if (!lat_n.exists(lat_key)) begin
      lat_n[lat_key] = 0;
      lat_sum[lat_key] = 0;
      lat_min[lat_key] = lat;
      lat_max[lat_key] = lat;
    end
    lat_n[lat_key]++;
    lat_sum[lat_key] += lat;
    if (lat < lat_min[lat_key]) lat_min[lat_key] = lat;
    if (lat > lat_max[lat_key]) lat_max[lat_key] = lat;
    if (rsp.result !== v.result || rsp.flags !== v.flags) begin
      string lanes;
      errors++;
      if (!fail_kind_rm.exists(key)) fail_kind_rm[key] = 0;
      fail_kind_rm[key]++;
      lanes = "";
      if (v.fmt == nj_fp_pkg::FpFmtVs && v.op != nj_fp_pkg::FpOpF2F) begin
        lanes = $sformatf(
            " (lane 1 %s, lane 0 %s)",
            rsp.result[63:32] === v.result[63:32] ? "matches" : "differs",
            rsp.result[31:0] === v.result[31:0] ? "matches" : "differs"
        );
      end
      if (errors == 1) first_error = v.describe();
      if (errors <= MaxPrint) begin
        $display("MISMATCH %s: result %016h flags %05b, expected %016h flags %05b%s", v.describe(),
                 rsp.result, rsp.flags, v.result, v.flags, lanes);
      end
    end
  endfunction

  // A reset discards every operation in flight.
  function automatic void drop_all();
    discarded += inflight.num();
    inflight.delete();
    accept_cycle.delete();
    accept_seq.delete();
  endfunction

  function automatic void report();
    $display("vectors checked per operation and format:");
    foreach (count_kind[k]) $display("  %-12s %6d", k, count_kind[k]);
    $display("vectors checked per operation, format and rounding mode:");
    foreach (count_kind_rm[k]) $display("  %-16s %6d", k, count_kind_rm[k]);
    if (errors != 0) begin
      $display("mismatches per operation, format and rounding mode:");
      foreach (fail_kind_rm[k]) $display("  %-16s %6d", k, fail_kind_rm[k]);
    end
    $display("issued %0d, checked %0d, discarded by reset %0d, out-of-order completions %0d",
             issued, checked, discarded, out_of_order);
  endfunction
endclass
