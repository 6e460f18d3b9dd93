// nj_l1_icache_lookup: s1 tag compare, parity check and line select of the L1 cache.
//
// Combinational. Per way: the meta word {data_par, tag_par, tag} and the line as read in
// s0, and the way's valid bit. A way matches when it is valid, its tag parity is good and
// its tag equals tag_i; it hits when it matches and the even parity of each of its eight
// 32-bit words is good. way_inval_o marks the valid ways to invalidate: a bad tag parity
// (whatever line was looked up) or a matching way with a bad data word (the lookup then
// misses and refills). hit_data_o is the line of the hit way, zero when none hits.
// At most one way matches, since a line is never allocated twice.
module nj_l1_icache_lookup #(
    parameter int unsigned Ways = 4,
    parameter int unsigned TagWidth = 21,
    localparam int unsigned WordsPerLine = 8,
    localparam int unsigned LineBits = 32 * WordsPerLine,
    localparam int unsigned MetaWidth = TagWidth + 1 + WordsPerLine
) (
    input  logic [Ways-1:0]                valid_i,
    input  logic [Ways-1:0][MetaWidth-1:0] meta_i,
    input  logic [Ways-1:0][ LineBits-1:0] data_i,
    input  logic [TagWidth-1:0]            tag_i,
    output logic [Ways-1:0]                way_hit_o,
    output logic [Ways-1:0]                way_inval_o,
    output logic [ LineBits-1:0]           hit_data_o
);

  logic [Ways-1:0] tag_par_ok;
  logic [Ways-1:0] data_par_ok;
  logic [Ways-1:0] way_match;

  always_comb begin : proc_parity
    for (int unsigned w = 0; w < Ways; w++) begin
      // Meta layout: [TagWidth-1:0] tag, [TagWidth] tag parity, above it word parities.
      tag_par_ok[w]  = !(^meta_i[w][TagWidth:0]);
      data_par_ok[w] = 1'b1;
      for (int unsigned j = 0; j < WordsPerLine; j++) begin
        if ((^data_i[w][32*j+:32]) != meta_i[w][TagWidth+1+j]) begin
          data_par_ok[w] = 1'b0;
        end
      end
    end
  end

  always_comb begin : proc_match
    for (int unsigned w = 0; w < Ways; w++) begin
      way_match[w] = valid_i[w] && tag_par_ok[w] && (meta_i[w][TagWidth-1:0] == tag_i);
      way_hit_o[w]   = way_match[w] && data_par_ok[w];
      way_inval_o[w] = valid_i[w] && (!tag_par_ok[w] || (way_match[w] && !data_par_ok[w]));
    end
  end

  always_comb begin : proc_select
    hit_data_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (way_hit_o[w]) begin
        hit_data_o = hit_data_o | data_i[w];
      end
    end
  end

endmodule
