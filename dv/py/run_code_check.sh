#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/py_codes"
mkdir -p "$out"
cd "$root"

# BUILD
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
    --top-module tb_cgen --Mdir "$out/obj" -o sim -f dv/unit/cgen/cgen.f \
    > "$out/build.log" 2>&1; then
  tail -20 "$out/build.log"
  echo "BUILD FAILED"
  exit 2
fi

# RUN AND CHECK
"$out/obj/sim" +verilator+seed+1 > "$out/sim.log" 2>&1
status=$?
if [ $status -ne 0 ]; then
  tail -20 "$out/sim.log"
  echo "code generator testbench exited with $status"
  exit 1
fi
python3 dv/py/check_codes.py --log "$out/sim.log"
