#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [unit...]
set -u
cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.txt}
work=${MUTANT_BUILD:-build/mut}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIME_LIMIT:-1800}
mkdir -p "$work"
work=$(cd "$work" && pwd)
table=$(realpath "$table")
export root table work limit

# ROW SELECTION
units=" $* "
rows=$(awk -F'\t' -v units="$units" '
  /^#/ || $1 == "id" || NF < 8 { next }
  units ~ /^ *$/ || index(units, " " $2 " ") { print $1 "\t" $8 }' "$table")
if [[ -z $rows ]]; then
  echo "no mutant selected from $table"
  exit 1
fi
export rows

# Long testbenches go first so that they do not finish last.
order() {
  awk -F'\t' '{ split($2, name, "."); weight = (name[1] == "top") ? 0 : (name[1] ~ /_smoke$/) ? 1 : 2
                print weight "\t" $0 }' | sort -s -k1,1n | cut -f2-
}

copy_tree() {
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/syn" "$root/sw" "$root/Makefile" "$1/"
}
export -f copy_tree

# Runs one test in a copy and prints its exit code (124 for a time-out).
run_test() {
  local dir=$1 tb=$2 test=$3
  (cd "$dir" && TEST_TIME_LIMIT=$limit JOBS=1 dv/run_tests.sh build "$tb" "$test" > build/logs/run_$test.txt 2>&1)
  awk -v tb="$tb" -v test="$test" '$2 == tb && $3 == test { print $4; found = 1 } END { if (!found) print "missing" }' \
    "$dir/build/logs/results.txt"
}
export -f run_test

# BASELINE
# Every test is first run on an unchanged copy, because a test that already fails kills nothing.
baseline_one() {
  local tb=$1 dir=$work/base/$1 test rc
  rm -rf "$dir"
  copy_tree "$dir"
  mkdir -p "$dir/build/logs"
  if ! (cd "$dir" && make --no-print-directory tb TB="$tb" BUILD=build JOBS=2 > build/logs/build.txt 2>&1); then
    for test in $(awk -F'\t' -v tb="$tb" '{ split($2, name, "."); if (name[1] == tb) print name[2] }' <<< "$rows" | sort -u); do
      echo "$tb.$test nobuild"
    done
    return
  fi
  for test in $(awk -F'\t' -v tb="$tb" '{ split($2, name, "."); if (name[1] == tb) print name[2] }' <<< "$rows" | sort -u); do
    rc=$(run_test "$dir" "$tb" "$test")
    echo "$tb.$test $rc"
  done
  rm -rf "$dir/build/$tb/obj"
}
export -f baseline_one

# MUTANT
mutant_one() {
  local id=$1 dir=$work/$1 unit file line class old new test tb name current indent
  IFS=$'\t' read -r _ unit file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  tb=${test%%.*}
  name=${test#*.}
  rm -rf "$dir"
  copy_tree "$dir"
  mkdir -p "$dir/build/logs"

  # Apply the change only where the old text is still found.
  current=$(sed -n "${line}p" "$dir/$file" 2>/dev/null | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "$id line_gone"
    return
  fi
  NEW=$new awk -v line="$line" 'NR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$root/$file" > "$dir/$file"

  if ! (cd "$dir" && make --no-print-directory tb TB="$tb" BUILD=build JOBS=2 > build/logs/build.txt 2>&1); then
    echo "$id no_build"
    return
  fi
  local rc
  rc=$(run_test "$dir" "$tb" "$name")
  rm -rf "$dir/build/$tb/obj"
  case $rc in
    0) echo "$id survived" ;;
    124) echo "$id timeout" ;;
    missing) echo "$id no_test" ;;
    *) echo "$id killed" ;;
  esac
}
export -f mutant_one

# RUN
start=$(date +%s)
results=$work/results.txt
{
  cut -f2 <<< "$rows" | cut -d. -f1 | sort -u | sed 's/^/base /'
  order <<< "$rows" | cut -f1 | sed 's/^/mutant /'
} | xargs -P "$jobs" -L 1 bash -c 'if [[ $0 == base ]]; then baseline_one "$1"; else mutant_one "$1"; fi' > "$results"

# SUMMARY
declare -A outcome baseline count
while read -r key value; do
  if [[ $key == m* && $key != *.* ]]; then outcome[$key]=$value; else baseline[$key]=$value; fi
done < "$results"
waived=" $(grep -v '^#' "$waivers" 2>/dev/null | awk '{ print $1 }' | tr '\n' ' ') "
failed=0
while IFS=$'\t' read -r id unit file line class old new test; do
  [[ -z ${outcome[$id]:-} ]] && continue
  result=${outcome[$id]}
  if [[ $result == killed && ${baseline[$test]:-missing} != 0 ]]; then
    result=baseline_fails
  elif [[ $result == survived && $waived == *" $id "* ]]; then
    result=waived
  fi
  case $result in
    survived | timeout | no_test | baseline_fails) failed=$((failed + 1)) ;;
  esac
  count[$result]=$((${count[$result]:-0} + 1))
  printf '%-4s %-10s %-15s %s:%s %s\n' "$id" "$unit" "$result" "$file" "$line" "$test"
done < <(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 8' "$table")
echo "mutants: ${count[killed]:-0} killed, ${count[survived]:-0} survived, ${count[waived]:-0} waived," \
  "${count[no_build]:-0} no build, ${count[line_gone]:-0} line gone, ${count[timeout]:-0} timeout," \
  "${count[baseline_fails]:-0} baseline fails, ${count[no_test]:-0} no test ($(($(date +%s) - start)) s)"
[[ $failed -eq 0 ]]
