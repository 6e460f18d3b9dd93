# nj_axi_interconnect, W beats: a manager's W beat is taken by one subordinate, the one
# its writes are outstanding at; per subordinate and manager the AWs not answered equal the
# routing FIFO entries, last W beats in the W slice and completed bursts; assumes
# axi_ic_writes and axi_ic_wdata; error subordinate cut out. Unbounded (k-induction).
# Run from the repository root:
#   sby -f dv/formal/axi_ic_wcount.sby -d build/formal/axi_ic_wcount
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_skid_buffer.sv nj_rr_arbiter.sv nj_fifo.sv nj_axi_err_sub.sv nj_axi_rsp_mux.sv nj_axi_interconnect.sv nj_axi_interconnect_formal_props.sv nj_axi_interconnect_formal.sv --top nj_axi_interconnect_formal -G ProofGroup=8
cutpoint c:* a:src=*nj_axi_err_sub.sv* %i
prep -top nj_axi_interconnect_formal

memory_map
opt -fast
splitcells
opt_clean

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/common/nj_skid_buffer.sv
rtl/common/nj_rr_arbiter.sv
rtl/common/nj_fifo.sv
rtl/axi/nj_axi_err_sub.sv
rtl/axi/nj_axi_rsp_mux.sv
rtl/axi/nj_axi_interconnect.sv
dv/assert/axi/nj_axi_interconnect_formal_props.sv
dv/formal/nj_axi_interconnect_formal.sv
