#!/usr/bin/env bash
# dl_las and dl_soft unit test: BUILD_DIR=dir SIZE=full|reduced run.sh
# COVERAGE=1 adds line and user coverage, written to coverage.dat in the build folder.
set -euo pipefail

HERE=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$HERE/../../.." && pwd)
SIZE=${SIZE:-full}
BUILD_DIR=${BUILD_DIR:-$ROOT/build/unit_dl_las}
SEED=${SEED:-20261}

case "$SIZE" in
  full) LAYERS=16; ENGINES=4 ;;
  reduced) LAYERS=4; ENGINES=1 ;;
  *) echo "SIZE must be full or reduced" >&2; exit 2 ;;
esac

OUT="$BUILD_DIR/dl_las_$SIZE"
mkdir -p "$OUT"

python3 "$HERE/gen_vectors.py" --out "$OUT/vectors" --size "$SIZE" --seed "$SEED"

verilator --binary --timing --assert --x-assign unique --x-initial unique -O1 -j "${BUILD_JOBS:-$(nproc)}" \
  ${COVERAGE:+--coverage-line --coverage-user} \
  -Wall -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -I"$ROOT/rtl" --top-module tb_dl_las -GN_LAYERS=$LAYERS -GN_ENGINES=$ENGINES \
  -Mdir "$OUT/obj" -o sim \
  "$ROOT/rtl/ram/dl_ram_1r1w.v" "$ROOT"/rtl/dl_las*.v "$ROOT"/rtl/dl_soft*.v \
  "$ROOT/dv/tb/checkers/dl_las_checker.sv" "$ROOT/dv/tb/checkers/dl_soft_checker.sv" \
  "$HERE/tb_dl_las.sv" > "$OUT/build.log" 2>&1 || { tail -40 "$OUT/build.log"; echo "BUILD FAILED"; exit 2; }

"$OUT/obj/sim" +VECTORS="$OUT/vectors" ${PLUSARGS:-} ${COVERAGE:++verilator+coverage+file+$OUT/coverage.dat} +verilator+quiet +verilator+rand+reset+2 +verilator+seed+"$SEED" | tee "$OUT/sim.log"
grep -q " 0 failed" "$OUT/sim.log"
