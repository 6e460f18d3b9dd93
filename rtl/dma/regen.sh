#!/usr/bin/env bash
# Regenerates the DMA engine's register block and its C header from
# rtl/dma/nj_dma_regs.rdl. The outputs are committed and never edited by hand.
set -euo pipefail
here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
rdl="${here}/nj_dma_regs.rdl"

mkdir -p "${here}/gen" "${root}/sw/include" "${root}/doc/gen"
peakrdl regblock "${rdl}" -o "${here}/gen" \
  --cpuif passthrough \
  --default-reset arst_n \
  --err-if-bad-addr \
  --addr-width 12 \
  --rt-read-fanin \
  --module-name nj_dma_regs \
  --package-name nj_dma_regs_pkg \
  --type-style hier
peakrdl c-header "${rdl}" -o "${root}/sw/include/nj_dma_regs.h" --type-style hier
table="${root}/doc/gen/nj_dma_regs_table.rst"
python3 "${root}/rtl/ctrl/nj_ctrl_regtable.py" "${rdl}" "${table}"
# The table writer is shared with the control block: name this map in its header lines.
sed -i -e 's#rtl/ctrl/regen.sh from rtl/ctrl/nj_ctrl_regs.rdl#rtl/dma/regen.sh from rtl/dma/nj_dma_regs.rdl#' \
  -e 's#Control block registers#DMA engine registers#' "${table}"
