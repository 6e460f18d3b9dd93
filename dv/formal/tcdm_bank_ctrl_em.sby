# nj_tcdm_bank control, edge_main (32 banks, 8 harts; the chapter's 512 rows), on the
# formal SRAM model (dv/formal/models): one response exactly two cycles after each accepted
# request and none otherwise (so one per grant, in grant order), sc_fail as the chapter's
# LR/SC rules give it, the reservation-clear broadcast, the merge hold, every other hold
# cycle a scrub access's (or the one cycle of a claim whose work a disable dropped), and
# pending scrub work issued within max(SCRUB_WAIT, 1) + 2 cycles. Unbounded: k-induction
# (smtbmc yices, depth 4) with the harness's lemmas (reservations, scrub wait count). Run
# from the repository root:
#   sby -f dv/formal/tcdm_bank_ctrl_em.sby -d build/formal/tcdm_bank_ctrl_em
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_ecc_pkg.sv nj_ecc_secded_enc.sv nj_ecc_secded_dec.sv nj_tech_sram_sp.sv nj_tcdm_amo_alu.sv nj_tcdm_bank_scrub.sv nj_tcdm_bank.sv nj_tcdm_bank_formal_props.sv nj_tcdm_bank_formal.sv --top nj_tcdm_bank_formal -G ProofGroup=1 -G NumBanks=32 -G NumHarts=8
prep -top nj_tcdm_bank_formal
memory_map
opt -fast

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/common/nj_ecc_pkg.sv
rtl/common/nj_ecc_secded_enc.sv
rtl/common/nj_ecc_secded_dec.sv
dv/formal/models/nj_tech_sram_sp.sv
rtl/tcdm/nj_tcdm_amo_alu.sv
rtl/tcdm/nj_tcdm_bank_scrub.sv
rtl/tcdm/nj_tcdm_bank.sv
dv/assert/tcdm/nj_tcdm_bank_formal_props.sv
dv/formal/nj_tcdm_bank_formal.sv
