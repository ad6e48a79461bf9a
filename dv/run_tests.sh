#!/usr/bin/env bash
# Builds the testbenches and runs the tests listed in dv/tb/*/tests.txt (or $TEST_LIST) in parallel.
# Usage: dv/run_tests.sh BUILD [TB [TEST]]
set -u
build=${1:-build}
only_tb=${2:-}
only_test=${3:-}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIME_LIMIT:-3000}
list_name=${TEST_LIST:-tests.txt}
mkdir -p "$build/logs"

tbs=()
for list in dv/tb/*/"$list_name"; do
  tb=$(basename "$(dirname "$list")")
  [[ -n $only_tb && $tb != "$only_tb" ]] && continue
  tbs+=("$tb")
done
if [[ ${#tbs[@]} -eq 0 ]]; then
  echo "no testbench found"
  exit 1
fi

# BUILD
# Testbenches build side by side with two compile jobs each, because Verilator's own front end
# runs on one core. The reverse order starts the longest builds (track, top_link, top) first.
build_one() {
  local build=$1 tb=$2
  if make --no-print-directory tb TB="$tb" BUILD="$build" JOBS=2 > "$build/logs/build_$tb.log" 2>&1; then
    echo "built $tb"
  else
    echo "BUILD FAILED: $tb (see $build/logs/build_$tb.log)"
    tail -20 "$build/logs/build_$tb.log"
  fi
}
export -f build_one
printf '%s\n' "${tbs[@]}" | sort -r | xargs -P $(( (jobs + 1) / 2 )) -I{} bash -c 'build_one "$0" {}' "$build" \
  > "$build/logs/builds.txt"
grep -v '^built ' "$build/logs/builds.txt"
mapfile -t build_failed < <(awk '/^BUILD FAILED:/ { print $3 }' "$build/logs/builds.txt")

# TEST LIST
jobfile="$build/logs/jobs.txt"
: > "$jobfile"
for tb in "${tbs[@]}"; do
  while read -r first rest; do
    [[ -z $first || $first == \#* ]] && continue
    kind=pass
    order=2
    if [[ $first == slow ]]; then
      order=1
      read -r first rest <<< "$rest"
    fi
    if [[ $first == xfail ]]; then
      kind=xfail
      read -r first rest <<< "$rest"
    fi
    [[ -n $only_test && $first != "$only_test" ]] && continue
    printf '%s %s %s %s %s\n' "$order" "$kind" "$tb" "$first" "$rest" >> "$jobfile"
  done < "dv/tb/$tb/$list_name"
done

if [[ ! -s $jobfile ]]; then
  echo "no test found"
  exit 1
fi

# Long statistics runs start first, so that they overlap the short tests.
sort -s -k1,1n "$jobfile" | cut -d' ' -f2- > "$jobfile.sorted"
mv "$jobfile.sorted" "$jobfile"

run_one() {
  local build=$1 limit=$2 kind=$3 tb=$4 name=$5
  shift 5
  local log="$build/logs/$tb.$name.log" rc
  if [[ ! -x $build/$tb/Vtb ]]; then
    echo "$kind $tb $name 1 0 0" ; echo "no binary" > "$log"; return
  fi
  local seed times TIMEFORMAT='%R %U %S'
  seed=$(printf '%s' "$tb.$name" | cksum | cut -d' ' -f1)
  times=$({ time timeout "$limit" "$build/$tb/Vtb" +verilator+rand+reset+2 +verilator+seed+$((seed % 1000000 + 1)) \
    "$@" > "$log" 2>&1; } 2>&1)
  rc=$?
  if [[ $rc -eq 0 ]] && ! tail -1 "$log" | grep -qx 'PASS'; then
    rc=1
  fi
  read -r wall user system <<< "$times"
  echo "$kind $tb $name $rc ${wall%.*} $(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')"
}
export -f run_one

# Each line of the results file is KIND TB TEST EXIT-CODE WALL-SECONDS PROCESSOR-SECONDS.
# Processor time is kept beside wall time, because on a shared machine only it compares across runs.
results="$build/logs/results.txt"
run_start=$(date +%s)
xargs -r -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "${@:5}"' "$build" "$limit" < "$jobfile" > "$results"

# SUMMARY
passed=0; failed=0; known=0
while read -r kind tb name rc seconds processor; do
  seconds="$seconds s, $processor s processor"
  if [[ $kind == xfail ]]; then
    known=$((known + 1))
    if [[ $rc -eq 0 ]]; then
      echo "KNOWN ISSUE NOW PASSES: $tb.$name ($seconds)"
    else
      echo "known issue: $tb.$name ($seconds)"
    fi
  elif [[ $rc -eq 0 ]]; then
    passed=$((passed + 1)); echo "ok: $tb.$name ($seconds)"
  else
    failed=$((failed + 1)); echo "FAILED: $tb.$name ($seconds, see $build/logs/$tb.$name.log)"
    tail -5 "$build/logs/$tb.$name.log"
  fi
done < <(sort -k2,3 "$results")
failed=$((failed + ${#build_failed[@]}))
echo "known issues run: $known"
echo "$passed passed, $failed failed, $(($(date +%s) - run_start)) s of tests on $jobs jobs"
[[ $failed -eq 0 && $passed -gt 0 ]]
