#!/usr/bin/env bash
# Top-level testbench on a gate-level netlist of dl_top_reduced, one case
#   syn/netlist/run_sim.sh CASE_DIR NETLIST_FILE ...
# Environment: BUILD_DIR (required), BUILD_JOBS (Verilator build threads, default 2),
# CASE_TIMEOUT (seconds, default 3600), SEED (default 1)
set -u

case_dir=$(cd "$1" && pwd) || exit 1
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=$(mkdir -p "$BUILD_DIR" && cd "$BUILD_DIR" && pwd)
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
seed=${SEED:-1}

# Testbench copy
# The AXI checker is bound to the netlist's top, because dl_top is no longer a
# module of its own there. The performance monitors are left out, because they
# probe signals inside the units.
sed -e 's/^bind dl_top axi_checker/bind dl_top_reduced axi_checker/' \
  -e '/`include "dv\/tb\/perf_monitor.sv"/d' "$root/dv/tb/tb_top.sv" >"$build_dir/tb_top.sv"
if grep -q 'perf_monitor' "$build_dir/tb_top.sv" || ! grep -q '^bind dl_top_reduced axi_checker' "$build_dir/tb_top.sv"; then
  echo "FAIL testbench copy: bind or include lines not found"
  exit 1
fi

# Cell models
# The platform's flops are UDPs, which Verilator evaluates without
# non-blocking assignment, so a value passes through a chain of flops in one
# clock edge. The flops come from dff_models.v instead, and the file of
# sequential cells is left out.
cell_models=()
for file in "$cells"/asap7sc7p5t_*RVT*.v; do
  case $file in *_SEQ_*) ;; *) cell_models+=("$file") ;; esac
done
cell_models+=("$root/syn/netlist/dff_models.v")

netlists=()
for file in "$@"; do netlists+=("$(cd "$(dirname "$file")" && pwd)/$(basename "$file")"); done

if ! (cd "$root" && verilator --binary --timing --assert -j "${BUILD_JOBS:-2}" -O2 \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-SPECIFYIGN \
  --top-module tb_top +define+DL_REDUCED -Irtl -I"$root" \
  "${cell_models[@]}" "$cells/empty.v" "$root/syn/netlist/fakeram_models.v" "${netlists[@]}" \
  "$root/dv/tb/tb_pkg.sv" "$root/dv/tb/axi_checker.sv" "$root/dv/tb/axi_mem.sv" "$root/dv/tb/axil_host.sv" \
  "$build_dir/tb_top.sv" --Mdir "$build_dir/obj" -o Vtb_top) >"$build_dir/build.log" 2>&1; then
  tail -n 30 "$build_dir/build.log"
  echo "FAIL build: see $build_dir/build.log"
  exit 1
fi

name=$(basename "$case_dir")
log=$build_dir/run_$name.log
timeout "${CASE_TIMEOUT:-3600}" "$build_dir/obj/Vtb_top" +CASE="$case_dir" +SEED="$seed" \
  +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q "^PASS " "$log"; then
  echo "PASS netlist/$name"
  exit 0
fi
echo "FAIL netlist/$name (exit $status)"
grep -E "^(ERROR|%Error|FAIL )|Assertion failed" "$log" | head -n 15 | sed 's/^/    /'
echo "    log: $log"
exit 1
