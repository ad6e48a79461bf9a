#!/usr/bin/env bash
set -euo pipefail
build=${1:-build/coverage}
jobs=${JOBS:-$(nproc)}
sim_jobs=${SIM_JOBS:-$jobs}
limit=${TEST_TIME_LIMIT:-900}
list=dv/coverage/tests.txt
hook=$(pwd)/dv/coverage/coverage_dump.cpp
flags="--coverage-line --coverage-user --output-split-cfuncs 1000 -LDFLAGS -Wl,--wrap=_ZN13VerilatedSymsD2Ev"

for tool in verilator verilator_coverage python3 make; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done

rm -rf "$build/data" "$build/logs" "$build/annotate"
mkdir -p "$build/data" "$build/logs"

# TEST LIST
# Arguments come from the test's own line in dv/tb/<tb>/tests.txt, so both runs stay the same
jobfile=$build/logs/jobs.txt
: > "$jobfile"
tbs=()
while read -r tb name extra; do
  [[ -z $tb || $tb == \#* ]] && continue
  if [[ -n $extra ]]; then
    echo "unexpected text after $tb $name in $list"
    exit 1
  fi
  line=$(awk -v name="$name" '{ sub(/^slow /, "") } $1 == name { print; exit }' "dv/tb/$tb/tests.txt")
  if [[ -z $line ]]; then
    echo "$tb.$name is not in dv/tb/$tb/tests.txt (or is marked xfail)"
    exit 1
  fi
  printf '%s %s\n' "$tb" "$line" >> "$jobfile"
  [[ " ${tbs[*]} " == *" $tb "* ]] || tbs+=("$tb")
done < "$list"

# BUILD
# make sees source changes only, so a change of the coverage options starts the builds afresh.
# The coverage set-up function of a large model is split, because gcc takes tens of minutes over
# it in one piece.
if [[ "$(cat "$build/obj/flags" 2>/dev/null)" != "$flags $hook" ]]; then
  rm -rf "$build/obj"
  mkdir -p "$build/obj"
  echo "$flags $hook" > "$build/obj/flags"
fi

# Two compile jobs per testbench, so that several testbenches build at once
build_one() {
  local build=$1 flags=$2 hook=$3 tb=$4
  if make --no-print-directory tb TB="$tb" BUILD="$build/obj" JOBS=2 VERILATOR="verilator $flags $hook" \
    > "$build/logs/build_$tb.log" 2>&1; then
    echo "built $tb"
  else
    echo "BUILD FAILED: $tb (see $build/logs/build_$tb.log)"
  fi
}
export -f build_one
printf '%s\n' "${tbs[@]}" | xargs -P $(( jobs > 2 ? jobs / 2 : 1 )) -I{} bash -c 'build_one "$0" "$1" "$2" {}' \
  "$build" "$flags" "$hook" | tee "$build/logs/builds.txt"
if grep -q '^BUILD FAILED' "$build/logs/builds.txt"; then
  exit 1
fi

# RUN
# Seeds are derived from the test name exactly as in dv/run_tests.sh
run_one() {
  local build=$1 limit=$2 tb=$3 name=$4
  shift 4
  local log=$build/logs/$tb.$name.log seed rc
  seed=$(printf '%s' "$tb.$name" | cksum | cut -d' ' -f1)
  timeout "$limit" "$build/obj/$tb/Vtb" +verilator+rand+reset+2 +verilator+seed+$((seed % 1000000 + 1)) \
    +verilator+coverage+file+"$build/data/$tb.$name.dat" "$@" > "$log" 2>&1 && rc=0 || rc=$?
  if [[ $rc -eq 0 ]] && ! tail -1 "$log" | grep -qx 'PASS'; then
    rc=1
  fi
  if [[ $rc -eq 0 ]] && ! compgen -G "$build/data/$tb.$name.dat.*" > /dev/null; then
    echo "no coverage data" >> "$log"
    rc=1
  fi
  echo "$tb $name $rc"
}
export -f run_one
xargs -P "$sim_jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "${@:4}"' "$build" "$limit" < "$jobfile" \
  > "$build/logs/results.txt"

failed=0
while read -r tb name rc; do
  if [[ $rc -ne 0 ]]; then
    echo "FAILED: $tb.$name (see $build/logs/$tb.$name.log)"
    failed=1
  fi
done < <(sort "$build/logs/results.txt")
echo "$(wc -l < "$build/logs/results.txt") coverage tests run"
[[ $failed -eq 0 ]] || exit 1

# MERGE AND REPORT
verilator_coverage --write "$build/merged.dat" "$build"/data/*.dat.*
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat"
verilator_coverage --annotate "$build/annotate" --annotate-min 1 "$build/merged.dat" > /dev/null
python3 dv/coverage/report.py --root "$(pwd)" --info "$build/merged.info" --data "$build/merged.dat" \
  --exclusions dv/coverage/exclusions.txt --uncovered "$build/uncovered.txt" | tee "$build/report.txt"
