// nj_fpu_tb_perf: latency and throughput of nj_fpu in cycles, every result still checked.
//
// Latency: operations issued one at a time into an idle FPU with out_ready high, from
// accept to result valid, per latency class (unit, format; division and square root on
// special operands apart). The FPU chapter's figures are the expected values: 4 for the
// pipelined units (FmaLatency) and for a division or square root on special operands; the
// measured table for division and square root (FP32 and SIMD 33 and 32, FP64 62 and 61).
// Throughput: long streams of FMA operations per format, and of all pipelined operations
// mixed, at full rate with out_ready high; the chapter says one operation per cycle, so a
// refused request fails. Divider under an FMA stream: a division followed at once by
// FMA operations at full rate must still complete (the FPU drops in_ready to free a slot).
class nj_fpu_tb_perf;
  nj_fpu_tb_agent agent;
  nj_fpu_tb_scoreboard sb;
  int unsigned failures;
  string first_failure;
  int unsigned per_class;
  nj_fpu_tb_vec work[$];  // the operations of one measurement

  function new(nj_fpu_tb_agent agent, nj_fpu_tb_scoreboard sb);
    this.agent = agent;
    this.sb = sb;
    per_class = 8;
  endfunction

  function automatic void fail(string msg);
    failures++;
    if (failures == 1) first_failure = msg;
    $display("PERF CHECK FAILED: %s", msg);
  endfunction

  function automatic int unsigned expected_latency(string cls);
    case (cls)
      "div_s", "div_vs": return 33;
      "div_d": return 62;
      "sqrt_s", "sqrt_vs": return 32;
      "sqrt_d": return 61;
      default: return nj_fp_pkg::FmaLatency;
    endcase
  endfunction

  task automatic full_rate();
    agent.gap_pct = 0;
    agent.gap_burst_pct = 0;
    agent.bp_pct = 0;
    agent.stall_pct = 0;
  endtask

  task automatic latency(ref nj_fpu_tb_vec vecs[$]);
    int unsigned taken[string];
    int unsigned lmin[string];
    int unsigned lmax[string];
    int unsigned exp_lat;
    full_rate();
    foreach (vecs[i]) begin
      string cls;
      cls = vecs[i].lat_class();
      if (!taken.exists(cls)) taken[cls] = 0;
      if (taken[cls] >= per_class) continue;
      taken[cls]++;
      work.delete();
      work.push_back(vecs[i]);
      agent.idle(2);
      agent.run(work);
      if (!lmin.exists(cls) || vecs[i].latency < lmin[cls]) lmin[cls] = vecs[i].latency;
      if (!lmax.exists(cls) || vecs[i].latency > lmax[cls]) lmax[cls] = vecs[i].latency;
    end
    foreach (lmax[cls]) begin
      $display("PERF fpu_latency_%s = %0d cycles", cls, lmax[cls]);
      if (lmin[cls] != lmax[cls]) begin
        $display("  (%s: %0d to %0d cycles over %0d operations)", cls, lmin[cls], lmax[cls],
                 taken[cls]);
      end
      exp_lat = expected_latency(cls);
      if (lmin[cls] != exp_lat || lmax[cls] != exp_lat) begin
        fail($sformatf(
             "latency of %s is %0d to %0d cycles, the FPU chapter gives %0d",
             cls,
             lmin[cls],
             lmax[cls],
             exp_lat
             ));
      end
    end
  endtask

  // Runs the operations in work at full rate.
  task automatic stream(string name);
    real cpo;
    full_rate();
    agent.idle(2);
    agent.run(work);
    cpo = real'(agent.stream_last_accept - agent.stream_first_accept + 1) /
        real'(agent.stream_accepts);
    $display("PERF fpu_%s_stream_cycles_per_op = %.3f cycles", name, cpo);
    $display("  (%s: %0d operations accepted in %0d cycles, %.3f operations per cycle)", name,
             agent.stream_accepts, agent.stream_last_accept - agent.stream_first_accept + 1,
             1.0 / cpo);
    if (agent.stream_refused != 0) begin
      fail($sformatf(
           "%s stream: in_ready low in %0d cycles with the output ready", name, agent.stream_refused
           ));
    end
  endtask

  function automatic string fmt_of(int unsigned i);
    return i == 0 ? "s" : i == 1 ? "d" : "vs";
  endfunction

  task automatic throughput(ref nj_fpu_tb_vec vecs[$]);
    for (int unsigned f = 0; f < 3; f++) begin
      work.delete();
      foreach (vecs[i]) begin
        if (vecs[i].is_fma() && vecs[i].fmt_name(vecs[i].fmt) == fmt_of(f)) begin
          work.push_back(vecs[i]);
        end
      end
      if (work.size() != 0) stream({"fma_", fmt_of(f)});
    end
    work.delete();
    foreach (vecs[i]) if (!vecs[i].is_divsqrt() && work.size() < 20000) work.push_back(vecs[i]);
    if (work.size() != 0) stream("pipelined_mix");
  endtask

  task automatic div_under_fma(ref nj_fpu_tb_vec vecs[$]);
    for (int unsigned f = 0; f < 3; f++) begin
      nj_fpu_tb_vec dv;
      dv = null;
      foreach (vecs[i]) begin
        if (dv == null && vecs[i].op == nj_fp_pkg::FpOpDiv && !vecs[i].special && vecs[i].fmt_name(
                vecs[i].fmt
            ) == fmt_of(
                f
            )) begin
          dv = vecs[i];
        end
      end
      if (dv == null) continue;
      work.delete();
      work.push_back(dv);
      foreach (vecs[i]) if (vecs[i].is_fma() && work.size() < 400) work.push_back(vecs[i]);
      full_rate();
      agent.idle(2);
      agent.run(work);
      $display("PERF fpu_latency_div_%s_under_fma_stream = %0d cycles", fmt_of(f), dv.latency);
      if (dv.latency > expected_latency({"div_", fmt_of(f)}) + 16) begin
        fail($sformatf("division (%s) behind an FMA stream took %0d cycles", fmt_of(f), dv.latency
             ));
      end
    end
  endtask

  task automatic run(ref nj_fpu_tb_vec vecs[$]);
    latency(vecs);
    throughput(vecs);
    div_under_fma(vecs);
  endtask
endclass
