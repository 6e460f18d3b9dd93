# Reachability of the cdc_sync proofs' cover statements (the cdc_sync_w1_hold harness and
# parameters, bounded cover): the output still at the old level two clk_i edges after the
# input changed (the 3-edge bound is tight under the synchronizer model), and a change on
# its way to the output. Run from the repository root:
#   sby -f dv/formal/cdc_sync_cover.sby -d build/formal/cdc_sync_cover
[options]
mode cover
depth 40
multiclock on

[engines]
smtbmc yices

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
