#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/formal"
mkdir -p "$build"
cd "$root/formal" || exit 1

if ! command -v sby >/dev/null; then
  echo "formal: sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi

proofs=(*.sby)
if [ ! -e "${proofs[0]}" ]; then
  echo "formal: no proofs in formal/"
  echo "0 passed, 1 failed"
  exit 1
fi

jobs=${LMK_JOBS:-$(nproc)}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1

prove() {
  local proof=$1
  local name=${proof%.sby}
  local start
  start=$(date +%s)
  sby -f -d "$build/$name" "$proof" >"$build/$name.log" 2>&1
  echo $(( $(date +%s) - start )) >"$build/$name.seconds"
}

# The proofs run side by side, and their lines follow in the order of the list.
for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  rm -f "$build/${proof%.sby}.seconds"
  prove "$proof" &
done
wait

passed=0
failed=0
for proof in "${proofs[@]}"; do
  name=${proof%.sby}
  seconds=$(cat "$build/$name.seconds" 2>/dev/null || echo 0)
  # The status file holds PASS only when every property is proved or held to the stated depth.
  status=$(head -n 1 "$build/$name/status" 2>/dev/null | cut -d' ' -f1)
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    status=${status:-ERROR}
  fi
  mode=$(sed -n 's/^mode[[:space:]]*//p' "$proof")
  depth=$(sed -n 's/^depth[[:space:]]*//p' "$proof")
  engine=$(sed -n '/^\[engines\]/,/^\[/{/^[a-z]/p}' "$proof" | head -n 1)
  case "$mode:$engine" in
    prove:abc\ pdr*) kind="PDR" ;;
    prove:*) kind="induction, k=${depth:-20}" ;;
    bmc:*) kind="bounded, depth ${depth:-20}" ;;
    *) kind="$mode" ;;
  esac
  printf '%-26s %-8s %-20s %4ds\n' "$name" "$status" "$kind" "$seconds"
  if [ "$status" != "PASS" ]; then
    grep -E "failed assertion|counterexample|ERROR|TIMEOUT|UNKNOWN" "$build/$name.log" | sed 's/^/    /'
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
