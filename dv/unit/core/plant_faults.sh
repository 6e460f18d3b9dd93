#!/bin/sh
# Plants one-line faults in scratch copies of the core RTL (under the build directory) and
# runs the core bench on each; every fault must make at least one test fail.
#   fault1: the execute-stage bypass compares only four bits of the register number
#   fault2: bgeu uses the signed comparison
#   fault3: MSI takes priority over MEI
#   fault4: sleep_o ignores outstanding memory accesses
# Usage: plant_faults.sh [build dir]; prints one line per fault and test.
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${1:-$root/build/core_tb}
gen_dir=$out
for f in fault1 fault2 fault3 fault4; do
  d=$out/$f
  rm -rf "$d"
  mkdir -p "$d"
  cp -r "$root/rtl/core" "$d/core"
  case $f in
    fault1) sed -i -e 's/if (e_early \&\& (e_rd == rs)/if (e_early \&\& (e_rd[3:0] == rs[3:0])/' \
              "$d/core/nj_core_decode.sv" ;;
    fault2) sed -i 's/3.b111:  br_taken_o = !br_ltu;/3'"'"'b111:  br_taken_o = !br_lt;/' \
              "$d/core/nj_core_alu.sv" ;;
    fault3) sed -i \
              -e 's/if (irq_active\[nj_pkg::IrqMei\]) begin/if (irq_active[nj_pkg::IrqMei] \&\& /' \
              -e 's/IrqMei\] \&\& $/IrqMei] \&\& !irq_active[nj_pkg::IrqMsi]) begin/' \
              "$d/core/nj_core_csr.sv" ;;
    fault4) sed -i 's/assign units_idle_o = lsu_idle \&\& /assign units_idle_o = /' \
              "$d/core/nj_core_exec.sv" ;;
  esac
  if diff -q "$root/rtl/core" "$d/core" > /dev/null; then
    echo "$f: not planted (pattern not found)"
    continue
  fi
  diff "$root/rtl/core" "$d/core" | grep '^[<>]' | sed "s/^/$f: /"
  sed -e "s|-F ../../../rtl/core/core.f|-F $d/core/core.f|" \
      -e "s|-F ../../../|-F $root/|" -e "s|^+incdir+.|+incdir+$here|" \
      -e "s|^nj_core_tb|$here/nj_core_tb|" -e "s|^tb_core.sv|$here/tb_core.sv|" \
      -e "s|^\.\./common/|$here/../common/|" \
      "$here/bench.f" > "$d/bench.f"
  (cd "$d" && verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -Wno-lint -Wno-style -F bench.f -Mdir obj -o Vtb_core -j 4 \
     --build-jobs 4 > build.log 2>&1) || { echo "$f: build failed"; continue; }
  caught=0
  grep -v '^#' "$here/tests.txt" | while read -r name args; do
    [ -n "$name" ] || continue
    (cd "$gen_dir" && timeout 300 "$d/obj/Vtb_core" +verilator+rand+reset+2 $args \
       > "$d/$name.log" 2>&1)
    if grep -q '^TEST PASSED' "$d/$name.log"; then
      echo "$f: $name passed"
    else
      echo "$f: $name FAILED: $(grep -m1 'TEST FAILED' "$d/$name.log")"
    fi
  done
done
