# nj_cdc_sync, Width 1, reset value 0 (QREQn in nj_power), every input level held across at
# least two clk_i edges (MinHold 2: QREQn is held by the Q-channel handshake; also the
# rtc_i synchronizer of nj_power_mtime, which the integration chapter limits to soc_clk_i/4),
# a free clock driving the input, the synchronizer with metastability (the formal model
# dv/formal/nj_tech_sync.sv), the reset from a pin through a reset synchronizer: reset
# value in reset, output equal to an input stable for 3 edges, no level lost or added.
# Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/cdc_sync_w1_hold.sby -d build/formal/cdc_sync_w1_hold
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_tech_sync.sv nj_rst_sync.sv nj_cdc_sync.sv nj_cdc_sync_formal.sv --top nj_cdc_sync_formal -G Width=1 -G ResetValue=0 -G MinHold=2
prep -top nj_cdc_sync_formal

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_sync.sv
dv/formal/nj_cdc_sync_formal.sv
