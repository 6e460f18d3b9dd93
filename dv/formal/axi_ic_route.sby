# nj_axi_interconnect: AW and AR at each subordinate port decode to it by the address map;
# the ID's manager field names a manager. Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/axi_ic_route.sby -d build/formal/axi_ic_route
[options]
mode prove


[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_skid_buffer.sv nj_rr_arbiter.sv nj_fifo.sv nj_axi_err_sub.sv nj_axi_rsp_mux.sv nj_axi_interconnect.sv nj_axi_interconnect_formal_props.sv nj_axi_interconnect_formal.sv --top nj_axi_interconnect_formal -G ProofGroup=2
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
