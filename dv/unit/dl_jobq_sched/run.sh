#!/bin/bash
# dl_jobq_sched unit test: turn order and charge shares, Verilator build and run.
# Usage: BUILD_DIR=<dir> [PLUSARGS=+odd_weights] dv/unit/dl_jobq_sched/run.sh
# COVERAGE=1 adds line and user coverage, written to coverage.dat in the build folder.
set -euo pipefail

HERE="$(cd "$(dirname "$0")" && pwd)"
ROOT="$(cd "$HERE/../../.." && pwd)"
BUILD_DIR="${BUILD_DIR:-$ROOT/build/unit_jobq_sched}"
OUT="$BUILD_DIR/dl_jobq_sched"
SEED="${SEED:-1}"
mkdir -p "$OUT"

# The checker file also binds into dl_jobq and dl_jobq_cell, so their files are compiled too
verilator --binary --timing --assert --x-assign unique --x-initial unique -O1 -j "${BUILD_JOBS:-$(nproc)}" \
  ${COVERAGE:+--coverage-line --coverage-user} \
  -Wno-fatal -Wno-lint -Wno-style -Werror-IMPLICIT -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -I"$ROOT/rtl" --top-module tb_dl_jobq_sched \
  -Mdir "$OUT/obj" -o sim \
  "$ROOT"/rtl/dl_jobq*.v "$ROOT/dv/tb/checkers/dl_jobq_checker.sv" \
  "$HERE/tb_dl_jobq_sched.sv" > "$OUT/build.log" 2>&1 ||
  { tail -40 "$OUT/build.log"; echo "BUILD FAILED"; echo "0 passed, 1 failed"; exit 2; }

"$OUT/obj/sim" ${COVERAGE:++verilator+coverage+file+$OUT/coverage.dat} +verilator+rand+reset+2 +verilator+seed+"$SEED" ${PLUSARGS:-} | tee "$OUT/sim.log"
grep -q " 0 failed" "$OUT/sim.log"
