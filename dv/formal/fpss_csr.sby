# nj_fpss_csr (one build for both configurations: the module has no parameter), against a
# reference model from the FP subsystem and custom instruction chapters: reads of the old
# value, the read-modify-write of each funct3, fflags accumulation, the abort sources giving
# abort_o in the same cycle with ABORTED and CAUSE recorded, the flush pulse after an abort
# once no FPU operation is in flight (and after clearing nj_ssr), bus_err_o sticky and
# cleared by an nj_fpstat write with ABORTED 0, the stream clock request. Unbounded (abc
# pdr). Run from the repository root:
#   sby -f dv/formal/fpss_csr.sby -d build/formal/fpss_csr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_fp_pkg.sv nj_fpss_pkg.sv nj_fpss_csr.sv nj_fpss_csr_formal.sv --top nj_fpss_csr_formal
prep -top nj_fpss_csr_formal

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/pkg/nj_fp_pkg.sv
rtl/fpss/nj_fpss_pkg.sv
rtl/fpss/nj_fpss_csr.sv
dv/formal/nj_fpss_csr_formal.sv
