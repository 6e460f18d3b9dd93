// nj_formal_anyseq: formal-only source of one free bit, a new value in every solver step, for
// the contract models in this folder. Read by Yosys's own front end (read_verilog -formal),
// which has $anyseq; read_slang drives a variable that nothing assigns with x, and each use of
// such an x may later become a different free value. No parameters: read_slang sees a module
// from another front end without them, so wider free values are one instance per bit.
module nj_formal_anyseq (
    output wire q_o
);

  assign q_o = $anyseq;

endmodule
