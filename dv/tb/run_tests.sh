#!/usr/bin/env bash
# Build the top-level testbench for one size and run case folders against it.
#   dv/tb/run_tests.sh full|reduced|all [CASE_DIR ...]
# Environment: BUILD_DIR (default build/tb), SEED (default 1), JOBS (parallel runs),
# EXCLUDE (regular expression of case names left out of a size's case list),
# STOP_ON_FAIL (start no further case once one has failed, for mutant runs),
# CASE_TIMEOUT (seconds per case, default 300, times TIMEOUT_SCALE, default 8 / nproc rounded up),
# RTL_FILES (file list, default rtl/dl_<size>.f),
# CHECKERS (bound checker files, default dv/tb/checkers/*.sv), PLUSARGS (added to every run),
# BUILD_JOBS (Verilator build threads, default nproc), OPT_FAST and OPT_GLOBAL (C++ optimization),
# REUSE_BUILD (run on the folder's finished build instead of building),
# COVERAGE (when set, line and user coverage with dv/coverage/cover_points.sv, one cov_<case>.dat
# per run in the build folder).
set -u

size=${1:-}

# Both sizes, one closing line
if [ "$size" = all ]; then
  shift
  total_passed=0
  total_failed=0
  # The two sizes build and run side by side, then report in order
  out_dir=$(mktemp -d)
  for one in full reduced; do
    SIZE_FILTER=1 "$0" "$one" "$@" >"$out_dir/$one.txt" 2>&1 &
  done
  wait
  for one in full reduced; do
    output=$(cat "$out_dir/$one.txt")
    grep -v -E '^[0-9]+ passed, [0-9]+ failed$' <<<"$output"
    counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' <<<"$output" | tail -n 1)
    if [ -z "$counts" ]; then
      echo "FAIL $one: no result line"
      total_failed=$((total_failed + 1))
      continue
    fi
    total_passed=$((total_passed + $(cut -d' ' -f1 <<<"$counts")))
    total_failed=$((total_failed + $(cut -d' ' -f3 <<<"$counts")))
  done
  rm -rf "$out_dir"
  echo "$total_passed passed, $total_failed failed"
  [ "$total_failed" -eq 0 ]
  exit
fi

case "$size" in
  full) defines="" ;;
  reduced) defines="+define+DL_REDUCED" ;;
  *)
    echo "usage: $0 full|reduced|all [CASE_DIR ...]" >&2
    exit 2
    ;;
esac
shift

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/tb}
build_dir=$(mkdir -p "$build_dir" && cd "$build_dir" && pwd)
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
# Case time-outs suit eight processors and are scaled up on smaller machines
timeout_scale=${TIMEOUT_SCALE:-$(((8 + $(nproc) - 1) / $(nproc)))}
case_timeout=$((${CASE_TIMEOUT:-300} * timeout_scale))
rtl_files=${RTL_FILES:-$root/rtl/dl_$size.f}
obj_dir=$build_dir/$size
tb=$root/dv/tb

if [ ! -f "$rtl_files" ]; then
  echo "FAIL build: RTL file list $rtl_files not found"
  echo "0 passed, 1 failed"
  exit 1
fi

# The park probes of dl_las, which the interface specification names, are read only when the
# RTL declares them, so that a design without them still builds and the cases that need them fail.
for file in $(grep -E '(^|/)dl_las\.v$' "$rtl_files"); do
  [ "${file#/}" = "$file" ] && file=$root/$file
  if grep -qw park_valid "$file" 2>/dev/null; then
    defines="$defines +define+DL_LAS_PARK_PROBES"
  fi
done

# A bound checker port tied to a signal the design no longer has would become an
# implicit net, so IMPLICIT stops the build.
# Build once per size. The C++ is compiled at -O1 because -Os spends many minutes on the
# largest generated files, and the cases are short enough that run time hardly matters.
checkers=${CHECKERS-$(ls "$tb"/checkers/*.sv 2>/dev/null || true)}
coverage_options=${COVERAGE:+--coverage-line --coverage-user}
coverage_files=${COVERAGE:+$root/dv/coverage/cover_points.sv}
build_options=(--binary --timing --assert -O2 $coverage_options
  --x-assign unique --x-initial unique
  -MAKEFLAGS "OPT_FAST=${OPT_FAST:--O1} OPT_SLOW=-O0 OPT_GLOBAL=${OPT_GLOBAL:--O1}"
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Werror-IMPLICIT
  --top-module tb_top $defines -Irtl
  -f "$rtl_files"
  "$tb/tb_pkg.sv" "$tb/axi_checker.sv" "$tb/axi_mem.sv" "$tb/axil_host.sv" $checkers $coverage_files "$tb/tb_top.sv"
  --Mdir "$obj_dir" -o Vtb_top)
mkdir -p "$obj_dir"

# Suite entries that share a finished build set REUSE_BUILD, so that two of them never rebuild one
# folder at the same time. The build they reuse must have been made with the same options.
if [ -n "${REUSE_BUILD:-}" ]; then
  if [ ! -x "$obj_dir/Vtb_top" ] || [ "$(cat "$obj_dir/build.ok" 2>/dev/null)" != "${build_options[*]}" ]; then
    echo "FAIL build ($size): no finished build with these options in $obj_dir to reuse"
    echo "0 passed, 1 failed"
    exit 1
  fi
else
  rm -f "$obj_dir/build.ok"
  if ! (cd "$root" && verilator -j "${BUILD_JOBS:-$(nproc)}" "${build_options[@]}") >"$obj_dir/build.log" 2>&1; then
    tail -n 30 "$obj_dir/build.log"
    echo "FAIL build ($size): see $obj_dir/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
  echo "${build_options[*]}" >"$obj_dir/build.ok"
fi

# Cases of this size: case.txt names the size, a case without one runs in both
case_size() {
  local s
  s=$(sed -n -E 's/^[[:space:]]*size[[:space:]:=]+([a-z]+).*/\1/p' "$1/case.txt" 2>/dev/null | head -n 1)
  echo "${s:-any}"
}

# Named folders run as given, unless both sizes were asked for
cases=()
if [ $# -gt 0 ] && [ -z "${SIZE_FILTER:-}" ]; then
  cases=("$@")
else
  if [ $# -gt 0 ]; then
    candidates=("$@")
  else
    candidates=("$root"/dv/tests/cases/*/)
  fi
  for dir in "${candidates[@]}"; do
    [ -d "$dir" ] || continue
    dir=${dir%/}
    if [ -n "${EXCLUDE:-}" ] && [[ $(basename "$dir") =~ ^(${EXCLUDE})$ ]]; then
      continue
    fi
    s=$(case_size "$dir")
    if [ "$s" = "$size" ] || [ "$s" = "any" ] || [ "$s" = "both" ]; then
      cases+=("$dir")
    fi
  done
fi

if [ ${#cases[@]} -eq 0 ]; then
  echo "FAIL no case folders for size $size"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  local dir=$1 name log status coverage_file=
  dir=$(cd "$dir" && pwd)
  name=$(basename "$dir")
  log=$obj_dir/run_$name.log
  rm -f "$obj_dir/cov_$name.dat"
  [ -n "${COVERAGE:-}" ] && coverage_file=+verilator+coverage+file+$obj_dir/cov_$name.dat
  if [ -n "${STOP_ON_FAIL:-}" ] && [ -e "$obj_dir/stop" ]; then
    echo "SKIP $size/$name (an earlier case failed)" >"$obj_dir/result_$name.txt"
    return
  fi
  timeout "$case_timeout" "$obj_dir/Vtb_top" +CASE="$dir" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $coverage_file ${PLUSARGS:-} >"$log" 2>&1
  status=$?
  {
    if [ $status -eq 0 ] && grep -q "^PASS " "$log"; then
      echo "PASS $size/$name"
    else
      if [ $status -eq 124 ]; then
        echo "FAIL $size/$name (killed after ${case_timeout} s)"
      elif [ $status -eq 0 ]; then
        echo "FAIL $size/$name"
      else
        echo "FAIL $size/$name (exit $status)"
      fi
      grep -E "^(ERROR|%Error)|Assertion failed" "$log" | grep -v "bytes differ" | head -n 15 | sed 's/^/    /'
      grep -E "bytes differ|^FAIL " "$log" | sed 's/^/    /'
      echo "    log: $log"
      [ -n "${STOP_ON_FAIL:-}" ] && touch "$obj_dir/stop"
    fi
  } >"$obj_dir/result_$name.txt"
}
export -f run_one
export obj_dir seed case_timeout size PLUSARGS STOP_ON_FAIL COVERAGE

# Results are printed in case order once every run has finished
rm -f "$obj_dir/stop"
for dir in "${cases[@]}"; do rm -f "$obj_dir/result_$(basename "$dir").txt"; done
printf '%s\n' "${cases[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}
passed=0
failed=0
for dir in "${cases[@]}"; do
  result=$obj_dir/result_$(basename "$dir").txt
  if [ -f "$result" ]; then
    cat "$result"
  else
    echo "FAIL $size/$(basename "$dir") (no result)"
  fi
  if [ -f "$result" ] && grep -q "^PASS " "$result"; then
    passed=$((passed + 1))
  elif [ -f "$result" ] && grep -q "^SKIP " "$result"; then
    :
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
