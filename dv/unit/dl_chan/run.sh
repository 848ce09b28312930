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

verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style ${COVERAGE:+--coverage-line --coverage-user} \
  --x-assign unique --x-initial unique -j "${BUILD_JOBS:-0}" -CFLAGS "${CFLAGS_OPT:--O1}" \
  -I"$ROOT/rtl" -I"$ROOT/rtl/ram" --top-module tb_dl_chan $PARAMS \
  --Mdir "$OUT/obj" -o tb_dl_chan \
  "$HERE/tb_dl_chan.sv" "$ROOT/dv/tb/checkers/dl_chan_checker.sv" \
  "$ROOT"/rtl/dl_chan*.v "$ROOT/rtl/dl_recip.v" "$ROOT/rtl/ram/dl_ram_1r1w.v" \
  > "$OUT/build.log" 2>&1 || { tail -30 "$OUT/build.log"; echo "BUILD FAILED"; echo "0 passed, 1 failed"; exit 2; }

"$OUT/obj/tb_dl_chan" ${PLUSARGS:-} ${COVERAGE:++verilator+coverage+file+$OUT/coverage.dat} +verilator+rand+reset+2 +verilator+seed+"$SEED" +vectors="$OUT/vectors.txt"
