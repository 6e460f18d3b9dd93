# nj_tcdm_xbar with sensor_node's 9 ports and AgeThreshold 8 on 2 banks (of 8; a port
# requests one bank at a time and each bank arbitrates alone, so two banks keep the
# interplay of ports that move between banks): a request waits at most the TCDM chapter's
# bound AgeThreshold + 2 + 3 * (NumPorts - 1) = 34 cycles, with merge holds of two cycles
# after any grant, no hold_i and no scrub. Unbounded (abc pdr). Run from the repository
# root:
#   sby -f dv/formal/tcdm_xbar_sn.sby -d build/formal/tcdm_xbar_sn
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_tcdm_arbiter.sv nj_tcdm_xbar_req_mux.sv nj_tcdm_xbar_rsp_mux.sv nj_tcdm_xbar.sv nj_tcdm_xbar_formal.sv --top nj_tcdm_xbar_formal -G NumPorts=9 -G NumBanks=2
prep -top nj_tcdm_xbar_formal

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/tcdm/nj_tcdm_arbiter.sv
rtl/tcdm/nj_tcdm_xbar_req_mux.sv
rtl/tcdm/nj_tcdm_xbar_rsp_mux.sv
rtl/tcdm/nj_tcdm_xbar.sv
dv/formal/nj_tcdm_xbar_formal.sv
