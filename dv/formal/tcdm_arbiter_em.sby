# nj_tcdm_arbiter, NumReq 41 (edge_main): grant one-hot or zero, only to requesters, index
# matching; while an aged request is present an aged one is granted; an aged request that
# stays requested is granted after at most NumReq - 1 grants to others.
# Unbounded: k-induction (smtbmc yices) with the priority-mask lemmas of the properties
# module, which make the bound inductive. Run from the repository root:
#   sby -f dv/formal/tcdm_arbiter_em.sby -d build/formal/tcdm_arbiter_em
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_tcdm_arbiter.sv nj_tcdm_arbiter_formal_props.sv nj_tcdm_arbiter_formal.sv --top nj_tcdm_arbiter_formal -G NumReq=41
prep -top nj_tcdm_arbiter_formal

[files]
rtl/tcdm/nj_tcdm_arbiter.sv
dv/assert/tcdm/nj_tcdm_arbiter_formal_props.sv
dv/formal/nj_tcdm_arbiter_formal.sv
