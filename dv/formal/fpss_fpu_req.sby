# nj_fpss_fpu_req (one build for both configurations: the module has no parameter): S1 valid
# from a load until the FPU takes it, presenting the loaded request with each forwarded
# operand that was not taken replaced by the forwarded value; a forward flag only in S1's
# first cycle, while its producer is on the FPU output, cleared after it; the forwarding
# record of pipelined FP-destination operations accepted three cycles earlier; the in-flight
# count (S1 plus accepted, not returned) and the clock enable. Unbounded (abc pdr). Run from
# the repository root:
#   sby -f dv/formal/fpss_fpu_req.sby -d build/formal/fpss_fpu_req
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_fp_pkg.sv nj_fpss_pkg.sv nj_fpss_fpu_req.sv nj_fpss_fpu_req_formal.sv --top nj_fpss_fpu_req_formal
prep -top nj_fpss_fpu_req_formal

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/pkg/nj_fp_pkg.sv
rtl/fpss/nj_fpss_pkg.sv
rtl/fpss/nj_fpss_fpu_req.sv
dv/formal/nj_fpss_fpu_req_formal.sv
