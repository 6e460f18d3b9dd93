// nj_formal_meta_sample: formal-only input stage of the synchronizer model nj_tech_sync in
// this folder; read by Yosys's own front end (read_verilog -formal -sv), which has the
// global clock of a multiclock proof (every solver step), where read_slang has none.
//
// q_o is d_i, or, by a free choice in every step (late), d_i as it was one solver step
// earlier. The two differ only in a step right after d_i changed. No reset: the earlier
// value starts free and follows d_i from the second step on.
module nj_formal_meta_sample (
    input  wire d_i,
    output wire q_o
);

  (* anyseq *) wire late;
  reg d_step_q;

  always @($global_clock) begin
    d_step_q <= d_i;
  end

  assign q_o = late ? d_step_q : d_i;

endmodule
