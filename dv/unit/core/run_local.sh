#!/bin/sh
# Builds the core bench into build/core_tb (gen.py, then Verilator) and runs tests.txt there.
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../../build/core_tb}
mkdir -p "$out"
cd "$out"
python3 "$here/gen.py" . > gen.log
verilator --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal \
  -Wno-lint -Wno-style --coverage-user -F "$here/bench.f" -Mdir obj -o Vtb_core \
  -j 4 --build-jobs 4 > build.log 2>&1 || { tail -20 build.log; exit 1; }
pass=0
fail=0
grep -v '^#' "$here/tests.txt" | while read -r name args; do
  [ -n "$name" ] || continue
  if timeout 600 ./obj/Vtb_core +verilator+rand+reset+2 $args > "$name.log" 2>&1 &&
     grep -q '^TEST PASSED' "$name.log"; then
    echo "PASS  $name $(grep '^PERF' "$name.log" | tr '\n' ' ')"
  else
    echo "FAIL  $name: $(grep -m1 'TEST FAILED\|%Error' "$name.log")"
  fi
done
