# Reachability of the cdc_handshake proof's cover statements (same harness, model and
# parameters, bounded cover): a payload waiting for dst_ready_i, two payloads delivered, and
# each of the four phases still open one receiving edge before its bound (the bounds are
# tight under the synchronizer model). Run from the repository root:
#   sby -f dv/formal/cdc_handshake_cover.sby -d build/formal/cdc_handshake_cover
[options]
mode cover
depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal -sv nj_formal_meta_sample.sv
read_slang -D FORMAL nj_tech_sync.sv nj_rst_sync.sv nj_cdc_handshake.sv nj_cdc_handshake_formal.sv --top nj_cdc_handshake_formal -G DataWidth=41
prep -top nj_cdc_handshake_formal

[files]
dv/formal/nj_formal_meta_sample.sv
dv/formal/nj_tech_sync.sv
rtl/common/nj_rst_sync.sv
rtl/common/nj_cdc_handshake.sv
dv/formal/nj_cdc_handshake_formal.sv
