# nj_cdc_handshake (both nj_debug_dmi crossings), 41-bit payload (nj_dmi_req_t's width; the
# 34-bit response is the same logic with fewer bits: one enabled flop per payload bit), two
# free clocks (multiclock on), synchronizers with metastability (the formal model
# dv/formal/nj_tech_sync.sv), both domain resets from one pin through reset synchronizers:
# at most one payload open, presented only while open, unchanged and held until ready;
# src_ready_o only after the four phases; payload register stable while open; phase bounds
# of 3, 4, 4 and 3 edges of the receiving clock. No interface rule assumed. Unbounded (abc
# pdr). Run from the repository root:
#   sby -f dv/formal/cdc_handshake.sby -d build/formal/cdc_handshake
[options]
mode prove
multiclock on

[engines]
abc pdr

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
