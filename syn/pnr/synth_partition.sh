#!/bin/bash
# Synthesis of one partition of a unit, its port check and its pins model
# Usage: synth_partition.sh <unit folder> <design> <config> <cores>
#
# A design without blocks goes through the flow's own synth target. The flow
# lays out every block (generate_abstract) before the Yosys steps of a design
# with blocks, so such a design runs the flow's two Yosys scripts directly,
# with the variables the flow exports for it and with each block as the pins
# model written here from the block's own netlist.
set -euo pipefail

work=$1
design=$2
config=$3
cores=$4
here="$(cd "$(dirname "$0")" && pwd)"
syn="$(cd "$here/.." && pwd)"

flow() {
  DL_UNIT=$design make -s --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$config" NUM_CORES="$cores" "$@"
}
flow_var() {
  flow "print-$1" | sed -n "s/^$1: //p"
}

cd "$work"
nickname=$(flow_var DESIGN_NICKNAME)
blocks=$(flow_var BLOCKS)
results=results/asap7/$nickname/base
reports=reports/asap7/$nickname/base

if [ -z "$blocks" ]; then
  flow synth > /dev/null
else
  # Every block needs its pins model in place
  for lib in $(flow_var BLOCK_TYP_LIBS); do
    if [ ! -f "$lib" ]; then
      echo "FAIL $design: no pins model $lib, synthesize the block first"
      exit 1
    fi
  done
  flow vars > /dev/null
  # shellcheck disable=SC1090
  source "objects/asap7/$nickname/base/vars.sh"
  export SCRIPTS_DIR=$FLOW_HOME/scripts
  for name in YOSYS_EXE YOSYS_FLAGS TIME_CMD; do
    export "$name=$(flow_var $name)"
  done
  mkdir -p "$RESULTS_DIR" "$LOG_DIR" "$REPORTS_DIR" "$OBJECTS_DIR"
  flow "$SDC_FILE_CLOCK_PERIOD" > /dev/null
  "$SCRIPTS_DIR/synth.sh" "$SCRIPTS_DIR/synth_canonicalize.tcl" "$LOG_DIR/1_1_yosys_canonicalize.log" > /dev/null
  "$SCRIPTS_DIR/synth.sh" "$SYNTH_SCRIPT" "$LOG_DIR/1_2_yosys.log" > /dev/null
fi

# Port budgets of constraints.sdc at WC, with the blocks as their pins models
libs=""
for lib in $(flow_var WC_LIB_FILES) $(flow_var BLOCK_TYP_LIBS); do
  case $lib in
    *_WC.lib) ;;
    *) libs="$libs $lib" ;;
  esac
done
sta_dir=$work/sta/$design
rm -rf "$sta_dir"
mkdir -p "$work/sta"
status=0
STA_LIBS="$libs" STA_NETLIST=$results/1_2_yosys.v STA_SDC=$syn/asap7/constraints.sdc STA_TOP=$design \
  STA_REPORT_DIR=$sta_dir sta -no_init -no_splash -exit "$syn/sta.tcl" > "$sta_dir.log" 2>&1 || status=$?
if [ ! -f "$sta_dir/summary.txt" ]; then
  echo "FAIL $design: no timing summary, see $sta_dir.log"
  exit 1
fi

# Pins model for the parent, where the flow looks for the block's abstract.
# The layout of the block later writes its own model over it.
STA_LIBS="$libs" STA_NETLIST=$results/1_2_yosys.v STA_TOP=$design STA_PERIOD=3000 \
  STA_REPORT_DIR=$sta_dir/model sta -no_init -no_splash -exit "$syn/hier/model.tcl" > "$sta_dir/model.log" 2>&1
cp "$sta_dir/model/model.lib" "$results/${design}_typ.lib"

cells=$(grep -m1 ' cells$' "$reports/synth_stat.txt" | awk '{print $1}')
macros=$(awk '$3 ~ /^(fake|dl_)/ {n += $1} END {print n + 0}' "$reports/synth_stat.txt")
echo "$design: cells $((cells - macros)), blocks and macros $macros, $(tr '\n' ' ' < "$sta_dir/summary.txt")"
exit $status
