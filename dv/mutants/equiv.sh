#!/usr/bin/env bash
# Usage: dv/mutants/equiv.sh ID [DEPTH]
# Proves with eqy that the module of mutant ID is equivalent to the unchanged one.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
depth=${2:-4}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=${MUTANT_BUILD:-build/mut}
IFS=$'\t' read -r _ unit file line class old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
top=$(basename "$file" .sv)
dir=$work/equiv/$id
rm -rf "$dir"
mkdir -p "$dir/gate"

# MUTATED COPY
cp -r rtl "$dir/gate/"
NEW=$new awk -v line="$line" 'NR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
  "$file" > "$dir/gate/$file"
files() { (cd "$1" && { syn/flist.sh rtl/common/common.f; syn/flist.sh "rtl/$unit/$unit.f"; } | awk '!seen[$0]++' | tr '\n' ' '); }
mkdir -p "$dir/gate/syn" && cp syn/flist.sh "$dir/gate/syn/"

cat > "$dir/$id.eqy" <<EOF
[gold]
read_slang $(files .) --top $top
prep -top $top
async2sync

[gate]
read_slang $(files "$dir/gate") --top $top
prep -top $top
async2sync

[strategy sby]
use sby
depth $depth
engine smtbmc bitwuzla
EOF
eqy -j "${JOBS:-$(nproc)}" -f "$dir/$id.eqy" -d "$dir/run" > "$dir/eqy.log" 2>&1 && { echo "$id equivalent ($top, depth $depth)"; exit 0; }
tail -5 "$dir/eqy.log"
echo "$id not proved equivalent"
exit 1
