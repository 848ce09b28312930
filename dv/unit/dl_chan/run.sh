#!/bin/bash
# dl_chan unit test: vectors from the model, Verilator build and run.
# Usage: BUILD_DIR=<dir> SIZE=full|reduced dv/unit/dl_chan/run.sh
# COVERAGE=1 adds line and user coverage, written to coverage.dat in the build folder.
set -euo pipefail

HERE="$(cd "$(dirname "$0")" && pwd)"
ROOT="$(cd "$HERE/../../.." && pwd)"
SIZE="${SIZE:-full}"
BUILD_DIR="${BUILD_DIR:-$ROOT/build/unit_chan}"
OUT="$BUILD_DIR/$SIZE"
SEED="${SEED:-1}"

case "$SIZE" in
  full) PARAMS="-GN_STREAMS=32 -GN_LAYERS=16 -GCHAN_MACS=32" ;;
  reduced) PARAMS="-GN_STREAMS=16 -GN_LAYERS=4 -GCHAN_MACS=8" ;;
  *) echo "SIZE must be full or reduced"; echo "0 passed, 1 failed"; exit 1 ;;
esac

mkdir -p "$OUT"
python3 "$HERE/gen_vectors.py" --size "$SIZE" --seed "$SEED" --out "$OUT/vectors.txt"

verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -Werror-IMPLICIT ${COVERAGE:+--coverage-line --coverage-user} \
  --x-assign unique --x-initial unique -j "${BUILD_JOBS:-$(nproc)}" -CFLAGS "${CFLAGS_OPT:--O1}" \
  -I"$ROOT/rtl" -I"$ROOT/rtl/ram" --top-module tb_dl_chan $PARAMS \
  --Mdir "$OUT/obj" -o tb_dl_chan \
  "$HERE/tb_dl_chan.sv" "$ROOT/dv/tb/checkers/dl_chan_checker.sv" "$ROOT/dv/tb/checkers/dl_chan_ldl_checker.sv" \
  "$ROOT"/rtl/dl_chan*.v "$ROOT/rtl/dl_sum_tree.v" "$ROOT/rtl/dl_recip.v" "$ROOT/rtl/ram/dl_ram_1r1w.v" \
  > "$OUT/build.log" 2>&1 || { tail -30 "$OUT/build.log"; echo "BUILD FAILED"; echo "0 passed, 1 failed"; exit 2; }

status=0
"$OUT/obj/tb_dl_chan" ${PLUSARGS:-} ${COVERAGE:++verilator+coverage+file+$OUT/coverage.dat} +verilator+rand+reset+2 +verilator+seed+"$SEED" +vectors="$OUT/vectors.txt" \
  | tee "$OUT/run.log" || status=$?
counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$OUT/run.log" | tail -n 1 || true)
passed=${counts%% passed*}
failed=$(sed -E 's/.* ([0-9]+) failed/\1/' <<<"$counts")
if [ -z "$counts" ]; then
  passed=0
  failed=1
fi

# dl_chan must take at most 480 cycles per 32x16 block back to back
if [ "$SIZE" = full ]; then
  max=$(sed -n -E 's/^cycles per 32x16 block back to back: mean [0-9]+, max ([0-9]+) over [0-9]+ intervals$/\1/p' "$OUT/run.log")
  if [ -z "$max" ]; then
    echo "FAIL cycles per block: no back-to-back figure printed"
    failed=$((failed + 1))
  elif [ "$max" -gt 480 ]; then
    echo "FAIL cycles per block: max $max above the limit of 480"
    failed=$((failed + 1))
  else
    echo "PASS cycles per block: max $max, limit 480"
    passed=$((passed + 1))
  fi
fi
echo "$passed passed, $failed failed"
[ "$status" -eq 0 ] && [ "$failed" -eq 0 ]
