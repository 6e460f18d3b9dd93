// nj_l0_lru: true least-recently-used order of a small fully associative buffer.
//
// An age matrix over Entries entries: older(i, j) is set when entry i was used less
// recently than entry j. Only the upper triangle (i < j) is stored; older(j, i) is its
// complement. Up to two uses per cycle are applied in order: use_a first, then use_b, so
// use_b ends as the most recent. victim_o is the one-hot oldest entry among cand_i (all
// zero when cand_i is zero), combinational from the stored order; uses take effect at the
// next clock edge. Reset order: entry 0 oldest, entry Entries-1 most recent.
module nj_l0_lru #(
    parameter int unsigned Entries = 4
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // uses this cycle (one-hot or zero each)
    input  logic [Entries-1:0] use_a_i,
    input  logic [Entries-1:0] use_b_i,
    // victim search
    input  logic [Entries-1:0] cand_i,
    output logic [Entries-1:0] victim_o
);

  if (Entries < 2) begin : gen_entries_check
    $error("nj_l0_lru: Entries must be at least 2");
  end

  // older_q[i][j] for i < j; other bits are unused and kept at zero.
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] older_d;
  logic [Entries-1:0][Entries-1:0] older_full;

  // Full matrix view of the stored triangle.
  always_comb begin : proc_full
    older_full = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        if (i < j) begin
          older_full[i][j] = older_q[i][j];
        end else if (i > j) begin
          older_full[i][j] = !older_q[j][i];
        end
      end
    end
  end

  // The oldest candidate is older than every other candidate.
  always_comb begin : proc_victim
    for (int unsigned i = 0; i < Entries; i++) begin
      victim_o[i] = cand_i[i];
      for (int unsigned j = 0; j < Entries; j++) begin
        if ((i != j) && cand_i[j] && !older_full[i][j]) begin
          victim_o[i] = 1'b0;
        end
      end
    end
  end

  // A use of entry u makes every other entry older than u: older(u, j) = 0 for u < j and
  // older(j, u) = 1 for j < u. use_b is applied after use_a.
  always_comb begin : proc_update
    older_d = older_q;
    for (int unsigned u = 0; u < Entries; u++) begin
      if (use_a_i[u]) begin
        for (int unsigned j = 0; j < Entries; j++) begin
          if (u < j) begin
            older_d[u][j] = 1'b0;
          end else if (j < u) begin
            older_d[j][u] = 1'b1;
          end
        end
      end
    end
    for (int unsigned u = 0; u < Entries; u++) begin
      if (use_b_i[u]) begin
        for (int unsigned j = 0; j < Entries; j++) begin
          if (u < j) begin
            older_d[u][j] = 1'b0;
          end else if (j < u) begin
            older_d[j][u] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_older_reg
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        for (int unsigned j = 0; j < Entries; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else begin
      older_q <= older_d;
    end
  end

endmodule
