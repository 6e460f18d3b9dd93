`verilator_config
// The SoC-face drains' AW length output repeats the len field of their AW record, which
// the faces pass whole.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/nj_cluster_soc_face.sv" -match "*s_aw_len_o*"
// Their busy output (drain mode with something open) is for the bound checkers and the unit
// bench; the reset sequence takes open_o.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/nj_cluster_soc_face.sv" -match "*busy_o*"
