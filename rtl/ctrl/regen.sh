#!/usr/bin/env bash
# Regenerates the control block's register block, its C header and its register table
# from rtl/ctrl/nj_ctrl_regs.rdl. The outputs are committed and never edited by hand.
set -euo pipefail
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
rdl="${here}/nj_ctrl_regs.rdl"

mkdir -p "${here}/gen" "${root}/sw/include" "${root}/doc/gen"
peakrdl regblock "${rdl}" -o "${here}/gen" \
  --cpuif passthrough \
  --default-reset arst_n \
  --err-if-bad-addr \
  --addr-width 12 \
  --rt-read-fanin \
  --module-name nj_ctrl_regs \
  --package-name nj_ctrl_regs_pkg \
  --type-style hier
peakrdl c-header "${rdl}" -o "${root}/sw/include/nj_ctrl_regs.h" --type-style hier
python3 "${here}/nj_ctrl_regtable.py" "${rdl}" "${root}/doc/gen/nj_ctrl_regs_table.rst"
