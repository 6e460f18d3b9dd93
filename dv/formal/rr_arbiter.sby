# nj_rr_arbiter, NumReq 4: one-hot grant, grant only to requesters, grant kept without
# advance, a requester held high granted within NumReq advances. Paths are relative to the
# repository root, where it runs:
#   sby -f dv/formal/rr_arbiter.sby -d build/formal/rr_arbiter
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_rr_arbiter.sv nj_rr_arbiter_formal.sv --top nj_rr_arbiter_formal -G NumReq=4
prep -top nj_rr_arbiter_formal

[files]
rtl/common/nj_rr_arbiter.sv
dv/formal/nj_rr_arbiter_formal.sv
