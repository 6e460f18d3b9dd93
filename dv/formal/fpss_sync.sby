# nj_fpss_sync (one build for both configurations: the module has no parameter): under the
# issue stage's slot and order rules, integer results in flight never above two and equal
# to the rd queue's count, no push into a full queue or buffer, sync_valid_o held with a
# stable payload until ready, and a tracked result taken by the core once, in issue order,
# with its rd, data and discard flag. Unbounded (abc pdr). Run from the repository root:
#   sby -f dv/formal/fpss_sync.sby -d build/formal/fpss_sync
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL nj_cfg_pkg.sv nj_pkg.sv nj_fifo.sv nj_skid_buffer.sv nj_fpss_sync.sv nj_fpss_sync_formal.sv --top nj_fpss_sync_formal
prep -top nj_fpss_sync_formal
memory_map

[files]
rtl/pkg/nj_cfg_pkg.sv
rtl/pkg/nj_pkg.sv
rtl/common/nj_fifo.sv
rtl/common/nj_skid_buffer.sv
rtl/fpss/nj_fpss_sync.sv
dv/formal/nj_fpss_sync_formal.sv
