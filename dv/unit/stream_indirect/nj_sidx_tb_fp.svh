// FP subsystem side of the indirect-stream bench (included in tb_stream_indirect): for every
// unit, pops with random gaps (checked against the reference's elements), reservations
// and pushes of random data after a random write-back delay, and the abort after a popped
// error element (a flush). Driven at the falling edge. Draws from its own generator.

nj_tb_rand_pkg::nj_tb_rand rng_cons;

initial begin
  rng_cons = new("tb_stream_indirect.consumer");
  for (int n = 0; n < N; n++) begin
    rd_pop[n] = 1'b0;
    wr_reserve[n] = 1'b0;
    wr_push[n] = 1'b0;
    wr_data[n] = '0;
  end
  forever begin
    @(negedge clk);
    for (int n = 0; n < N; n++) begin
      rd_pop[n] = 1'b0;
      wr_reserve[n] = 1'b0;
      wr_push[n] = 1'b0;
      if (rst_n && !u[n].hold && !u[n].flush_req && !flush[n]) consumer_step(n);
    end
  end
end

// The bench's own flush after a popped error element (the FP subsystem's abort), never in
// a cycle where a configuration access of that unit is accepted.
initial begin
  bit pulse[N];
  for (int n = 0; n < N; n++) pulse[n] = 1'b0;
  forever begin
    @(negedge clk);
    #2;
    for (int n = 0; n < N; n++) begin
      if (pulse[n]) begin
        flush[n] = 1'b0;
        pulse[n] = 1'b0;
      end else if (u[n].flush_req && !(scfg_valid[n] && scfg_ready[n])) begin
        flush[n] = 1'b1;
        u[n].flush_req = 1'b0;
        pulse[n] = 1'b1;
      end
    end
  end
end

function automatic void push_one(int n);
  push_pend_t p;
  logic [63:0] v;
  p = u[n].push_pend.pop_front();
  v = rng_cons.next64();
  wr_push[n] = 1'b1;
  wr_data[n] = v;
  if (p.k < u[n].discard_from[p.job]) u[n].wpush.push_back('{job: p.job, k: p.k, data: v});
endfunction

task automatic consumer_step(int n);
  if (u[n].push_pend.size() != 0 && u[n].push_pend[0].due <= cyc) push_one(n);
  if (u[n].work.size() == 0) return;
  if (!u[n].work[0].write) begin
    if (rd_valid[n] && u[n].pops < u[n].pop_limit && (rng_cons.urange(99) < u[n].pop_pct)) begin
      exp_pop_t e;
      rd_pop[n] = 1'b1;
      if (u[n].exp_pop.size() == 0) fail($sformatf("unit %0d: element that was never expected", n));
      e = u[n].exp_pop.pop_front();
      if (e.job != u[n].work[0].job) fail($sformatf("unit %0d: element of another job", n));
      if (rd_err[n] !== e.err) begin
        fail($sformatf("unit %0d job %0d element %0d: err %0d, expected %0d", n, e.job, e.k,
                       rd_err[n], e.err));
      end
      if (!e.err && rd_data[n][Flen-1:0] !== e.data[Flen-1:0]) begin
        fail($sformatf("unit %0d job %0d element %0d: data %h, expected %h", n, e.job, e.k,
                       rd_data[n], e.data));
      end
      u[n].pops++;
      if (u[n].first_pop_cyc < 0) u[n].first_pop_cyc = cyc;
      u[n].last_pop_cyc = cyc;
      u[n].work[0].count--;
      if (e.err) begin
        u[n].err_pops++;
        if (u[n].flush_on_err) u[n].flush_req = 1'b1;
      end
      if (u[n].work[0].count == 0) void'(u[n].work.pop_front());
    end
  end else if (wr_ready[n] && (rng_cons.urange(99) < u[n].reserve_pct)) begin
    int id;
    int delay;
    id = u[n].work[0].job;
    wr_reserve[n] = 1'b1;
    delay = u[n].push_delay_min + int'(rng_cons.urange(u[n].push_delay_max - u[n].push_delay_min));
    u[n].push_pend.push_back('{job: id, k: u[n].push_k[id], due: cyc + longint'(delay)});
    u[n].push_k[id]++;
    u[n].work[0].count--;
    if (u[n].work[0].count == 0) void'(u[n].work.pop_front());
    // A slot reserved in this cycle may be pushed in the same cycle.
    if (!wr_push[n] && u[n].push_pend[0].due <= cyc) push_one(n);
  end
endtask
