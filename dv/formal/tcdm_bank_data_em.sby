# nj_tcdm_bank data, edge_main (32 banks, 8 harts; the chapter's 512 rows), on the formal
# SRAM model (dv/formal/models) with one followed row (a free constant) and single-bit
# errors injected into it in any cycle: every read, LR, SC and AMO of that row returns its
# last written value (full writes at s1, partial-write merges, SC and AMO results at s3),
# never an uncorrectable error; the stored word is always the valid code word of that value
# plus the injected error, so a scrub repair rewrites the same value; a repair writes the
# row only while it holds an error, and a corrected read that queues it has the error gone
# within max(SCRUB_WAIT, 1) + 7 cycles. The SECDED contract (tcdm_bank_ecc) is assumed.
# Unbounded: k-induction (smtbmc yices, depth 4). Run from the repository root:
#   sby -f dv/formal/tcdm_bank_data_em.sby -d build/formal/tcdm_bank_data_em
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_ecc_pkg.sv nj_ecc_secded_enc.sv nj_ecc_secded_dec.sv nj_tech_sram_sp.sv nj_tcdm_amo_alu.sv nj_tcdm_bank_scrub.sv nj_tcdm_bank.sv nj_tcdm_bank_formal_props.sv nj_tcdm_bank_formal.sv --top nj_tcdm_bank_formal -G ProofGroup=2 -G NumBanks=32 -G NumHarts=8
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
