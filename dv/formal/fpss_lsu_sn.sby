# nj_fpss_lsu, Flen 32 (sensor_node): the accesses in the unit and ready_o, request held until
# granted, one completion three cycles after each grant; a tracked access's TCDM request
# (word address, write enable, byte enables, write data, hart, no AMO) and its completion
# (rd written once with the word or the FP32 half, or ld_err_o and no write on an
# error; st_err_o; caq_pop_o once); one access per cycle under grants in every cycle.
# Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/fpss_lsu_sn.sby -d build/formal/fpss_lsu_sn
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_skid_buffer.sv nj_fpss_lsu.sv nj_fpss_lsu_formal.sv --top nj_fpss_lsu_formal -G Flen=32
prep -top nj_fpss_lsu_formal

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/common/nj_skid_buffer.sv
rtl/fpss/nj_fpss_lsu.sv
dv/formal/nj_fpss_lsu_formal.sv
