# nj_cdc_sync, Width 9, reset value 0 (edge_main's level synchronizer {cluster_busy_i,
# irq_ext_i} in nj_power_qactive; irq_ext_i in nj_cluster_sys_ctrl has 8 of its bits and
# sensor_node's have 2 and 3 bits of the same logic), each input bit driven from its own free
# clock with no rule (a pulse may be missed), synchronizers with metastability (the formal
# model dv/formal/nj_tech_sync.sv), the reset from a pin through a reset synchronizer:
# every bit at its reset value in reset and equal to its input once that has been stable
# for 3 clk_i edges. Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/cdc_sync_w9.sby -d build/formal/cdc_sync_w9
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_tech_sync.sv nj_rst_sync.sv nj_cdc_sync.sv nj_cdc_sync_formal.sv --top nj_cdc_sync_formal -G Width=9 -G ResetValue=0
prep -top nj_cdc_sync_formal

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_sync.sv
dv/formal/nj_cdc_sync_formal.sv
