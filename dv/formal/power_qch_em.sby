# nj_power at edge_main: the Q-channel triple {QREQn, QACCEPTn, QDENY} is always one of
# the six legal states and changes only along the handshake transitions, QACCEPTn and
# QDENY are low during reset (the device leaves reset in STOPPED or EXIT) and QACCEPTn rises
# at most 4 cycles after QREQn, for a controller that follows the QREQn rules (either level
# in reset) and any quiesce condition. Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/power_qch_em.sby -d build/formal/power_qch_em
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_tech_sync.sv nj_cdc_sync.sv nj_cdc_handshake.sv nj_power_axi_mon.sv nj_power_qactive.sv nj_power_mtime.sv nj_power.sv nj_power_formal_props.sv nj_power_formal.sv --top nj_power_formal -G CfgSel=0
prep -top nj_power_formal

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/tech/nj_tech_sync.sv
rtl/common/nj_cdc_sync.sv
rtl/common/nj_cdc_handshake.sv
rtl/power/nj_power_axi_mon.sv
rtl/power/nj_power_qactive.sv
rtl/power/nj_power_mtime.sv
rtl/power/nj_power.sv
dv/assert/power/nj_power_formal_props.sv
dv/formal/nj_power_formal.sv
