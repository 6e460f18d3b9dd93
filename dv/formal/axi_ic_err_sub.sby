# nj_axi_err_sub: DECERR on every B and R, len + 1 R beats with last on the final one, one B
# per AW after its W burst, IDs, handshakes. Unbounded (k-induction). Run from the repository root:
#   sby -f dv/formal/axi_ic_err_sub.sby -d build/formal/axi_ic_err_sub
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_axi_err_sub.sv nj_axi_err_sub_formal_props.sv nj_axi_err_sub_formal.sv --top nj_axi_err_sub_formal
prep -top nj_axi_err_sub_formal
opt -fast

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/axi/nj_axi_err_sub.sv
dv/assert/axi/nj_axi_err_sub_formal_props.sv
dv/formal/nj_axi_err_sub_formal.sv
