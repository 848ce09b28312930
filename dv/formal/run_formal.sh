#!/usr/bin/env bash
# Runs every SymbiYosys proof under dv/formal and fails unless each one passes
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-build/formal}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}
limit=${PROOF_TIMEOUT:-1800}

# Time-outs in seconds of proofs that do not take PROOF_TIMEOUT
declare -A proof_limit=(
  [dl_las_pool_slots]=1800
  [dl_dma_rd_bursts]=300
  [dl_dma_wr_bursts]=900
)
export TMPDIR=${TMPDIR:-/tmp}

mkdir -p "$build"
build=$(cd "$build" && pwd)

if [ $# -gt 0 ]; then
  proofs=("$@")
else
  proofs=()
  for sby in "$here"/*/*.sby; do
    proofs+=("$(basename "$(dirname "$sby")")")
  done
fi

if [ ${#proofs[@]} -eq 0 ]; then
  echo "no proof found under $here"
  exit 1
fi

for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL missing tool $tool"
    exit 1
  fi
done

run_one() {
  local name=$1
  local sby="$here/$name/$name.sby"
  local out="$build/$name"
  local seconds=${proof_limit[$name]:-$limit}
  local start
  start=$(date +%s)
  rm -rf "$out"
  (cd "$here/$name" && timeout -k 10 "$seconds" sby -f "$sby" -d "$out" >"$build/$name.log" 2>&1)
  local rc=$?
  local status
  status=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$build/$name.log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    status="TIMEOUT"
  elif [ -z "$status" ]; then
    status="ERROR"
  fi
  local verdict=FAIL
  if [ $rc -eq 0 ] && [ "$status" = "PASS" ]; then
    verdict=PASS
  fi
  echo "$verdict $name ($status, $(($(date +%s) - start)) s, log $build/$name.log)" >"$build/$name.verdict"
}

for name in "${proofs[@]}"; do
  rm -f "$build/$name.verdict"
done

running=0
for name in "${proofs[@]}"; do
  if [ ! -f "$here/$name/$name.sby" ]; then
    echo "FAIL $name (no $name.sby)" >"$build/$name.verdict"
    continue
  fi
  run_one "$name" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# A failing proof listed in dv/known_failures.txt as formal/<proof> is still counted as failed, and
# fails the run unless the listing waives its verdict line and every assertion and ERROR line of its log
python=${PYTHON:-python3}
passed=0
failed=0
unexpected=0
for name in "${proofs[@]}"; do
  if [ ! -f "$build/$name.verdict" ]; then
    echo "FAIL $name (no verdict)" >"$build/$name.verdict"
  fi
  cat "$build/$name.verdict"
  if grep -q '^PASS' "$build/$name.verdict"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -h "failed assertion\|ERROR" "$build/$name.log" 2>/dev/null | head -n 5
    if ! { cat "$build/$name.verdict"; grep -h "failed assertion\|ERROR" "$build/$name.log" 2>/dev/null; } |
      "$python" "$here/../run_suite.py" --check-known "formal/$name"; then
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]
