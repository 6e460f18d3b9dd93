# nj_cdc_sync, Width 3 (sensor_node's level synchronizers), reset value 3'b101 (per-bit
# reset values; every instance in rtl/ has 0): each bit at its own reset value in reset
# and equal to its input once that has been stable for 3 clk_i edges, inputs free, on
# free clocks, synchronizers with metastability (the formal model dv/formal/nj_tech_sync.sv),
# the reset from a pin through a reset synchronizer. Unbounded (abc pdr). Run from the
# repository root:
#   sby -f dv/formal/cdc_sync_w3_rv5.sby -d build/formal/cdc_sync_w3_rv5
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_tech_sync.sv nj_rst_sync.sv nj_cdc_sync.sv nj_cdc_sync_formal.sv --top nj_cdc_sync_formal -G Width=3 -G ResetValue=5
prep -top nj_cdc_sync_formal

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_sync.sv
dv/formal/nj_cdc_sync_formal.sv
